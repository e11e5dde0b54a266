// ----------------------------------------------------------------------------
// lgh_age_prefix.sv
// Older flagged entry of a circular queue
// ----------------------------------------------------------------------------

module lgh_age_prefix #(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0] flag_i,
    input  logic [  IDX_W-1:0] head_i,
    output logic [ENTRIES-1:0] older_o
);

  localparam int unsigned LEVELS = $clog2(ENTRIES);

  logic [ENTRIES-1:0] upper;
  logic [ENTRIES-1:0] flag_upper;
  logic               any_upper;
  logic [ENTRIES-1:0] below_all  [LEVELS+1];
  logic [ENTRIES-1:0] below_upper[LEVELS+1];

  // Entries at or after the head
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      upper[entry] = IDX_W'(entry) >= head_i;
    end
    flag_upper = flag_i & upper;
    any_upper  = |flag_upper;
  end

  // Exclusive prefix OR in index order, the span doubling at each level
  assign below_all[0]   = {flag_i[ENTRIES-2:0], 1'b0};
  assign below_upper[0] = {flag_upper[ENTRIES-2:0], 1'b0};

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    assign below_all[level+1]   = below_all[level] | (below_all[level] << (1 << level));
    assign below_upper[level+1] = below_upper[level] | (below_upper[level] << (1 << level));
  end

  // An entry below the head is younger than every entry at or after it
  assign older_o = below_upper[LEVELS] | (~upper & ({ENTRIES{any_upper}} | below_all[LEVELS]));

endmodule
