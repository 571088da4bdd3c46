// =============================================================================
// pcn_formal_pkg.sv : reduced transfer types of the proofs
// =============================================================================

package pcn_formal_pkg;
  import pcn_pkg::*;

  // Job with every field the queue tests, two bits wide
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [1:0]          window_start;
    logic [1:0]          window_len;
    logic [1:0]          nsym;
  } pcn_small_job_t;

endpackage
