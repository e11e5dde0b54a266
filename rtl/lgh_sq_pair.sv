// ----------------------------------------------------------------------------
// lgh_sq_pair.sv
// Paired departure of two senior stores
// ----------------------------------------------------------------------------

module lgh_sq_pair
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    // Head and the entry behind it, of which the decision reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input sq_head_t head_entry_i,
    input sq_head_t behind_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     head_committed_i,
    input logic     behind_committed_i,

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
    logic same_line;

    // Decision from the registered copies
    assign same_line =
        (head_entry_i.pa[PA_W-1:LINE_OFF_W] == behind_entry_i.pa[PA_W-1:LINE_OFF_W]) &&
        (head_entry_i.va[VWORD_ADDR_W-1:VLINE_LO] == behind_entry_i.va[VWORD_ADDR_W-1:VLINE_LO]);

    assign pair_o = head_committed_i && behind_committed_i && plain_store(
        head_entry_i
    ) && plain_store(
        behind_entry_i
    ) && same_line;
  end else begin : g_single
    assign pair_o = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    assign unused_inputs = ^{head_entry_i, behind_entry_i, head_committed_i, behind_committed_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
