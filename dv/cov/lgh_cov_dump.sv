// ----------------------------------------------------------------------------
// lgh_cov_dump.sv
// Coverage database write at model final
// ----------------------------------------------------------------------------

module lgh_cov_dump;

  import "DPI-C" function void lgh_cov_write();

  // The testbenches never write the database themselves, and the counters
  // are freed with the model, so it is written from the final block.
  final lgh_cov_write();

endmodule
