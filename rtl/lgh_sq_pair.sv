// ----------------------------------------------------------------------------
// lgh_sq_pair.sv
// Paired departure of two senior stores
// ----------------------------------------------------------------------------

module lgh_sq_pair
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Head and the entry behind it, of which the decision reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input sq_head_t head_entry_i,
    input sq_head_t behind_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     head_committed_i,

    // Positions of the next cycle
    input sq_pos_t head_next_i,
    input sq_pos_t commit_next_i,

    output logic pair_o
);

  localparam int unsigned VLINE_LO = LINE_OFF_W - WORD_OFF_W;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic plain_store(sq_head_t entry);
    return entry.valid && (entry.op == MOP_STORE) && entry.addr_valid && entry.data_valid &&
        !entry.faulted && !entry.split;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  if (SP_N > 1) begin : g_pair
    logic    behind_committed_q;
    sq_pos_t behind_next;
    logic    same_line;

    // Committed entries form a prefix of the queue, so the entry behind the
    // head is committed when the commit point lies past it
    always_comb begin
      behind_next = head_next_i;
      if (head_next_i.idx == SQ_IDX_W'(SQ_N - 1)) begin
        behind_next.idx  = '0;
        behind_next.wrap = ~head_next_i.wrap;
      end else begin
        behind_next.idx = head_next_i.idx + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        behind_committed_q <= 1'b0;
      end else begin
        behind_committed_q <= (head_next_i != commit_next_i) && (behind_next != commit_next_i);
      end
    end

    // Decision from the registered copies
    assign same_line =
        (head_entry_i.pa[PA_W-1:LINE_OFF_W] == behind_entry_i.pa[PA_W-1:LINE_OFF_W]) &&
        (head_entry_i.va[VWORD_ADDR_W-1:VLINE_LO] == behind_entry_i.va[VWORD_ADDR_W-1:VLINE_LO]);

    assign pair_o = head_committed_i && behind_committed_q && plain_store(
        head_entry_i
    ) && plain_store(
        behind_entry_i
    ) && same_line;
  end else begin : g_single
    assign pair_o = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    assign unused_inputs = ^{head_entry_i, behind_entry_i, head_committed_i, head_next_i,
                             commit_next_i, clk_i, rst_ni};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
