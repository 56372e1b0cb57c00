// =============================================================================
// kun_compare_pkg.sv
// Compare unit vectors
// =============================================================================

package kun_compare_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Compared vector
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      dreq_valid;
    kun_dreq_t dreq;
    logic      freq_valid;
    kun_freq_t freq;
  } kun_compare_vec_t;

  // ---------------------------------------------------------------------------
  // Field differences
  // ---------------------------------------------------------------------------

  // One bit per compared field, in reporting priority order
  typedef struct packed {
    logic dreq_valid;
    logic op;
    logic id;
    logic addr;
    logic size;
    logic data;
    logic amo;
    logic order;
    logic pc;
    logic freq_valid;
    logic freq_id;
    logic freq_addr;
  } kun_compare_field_diff_t;

endpackage
