// =============================================================================
// kun_ingress_pkg.sv
// Ingress request, bounds and skew-line records
// =============================================================================

package kun_ingress_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Leading data requests
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      device;
    kun_dreq_t req;
  } lead_req_t;

  // A request address against the bounds of every device range
  typedef struct packed {
    logic [NUM_DEV_RANGES-1:0] above_base;
    logic [NUM_DEV_RANGES-1:0] below_limit;
  } dev_bounds_t;

  typedef struct packed {
    dev_bounds_t bounds;
    kun_dreq_t   req;
  } lead_entry_t;

  // ---------------------------------------------------------------------------
  // Skew lines toward the trailing core
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      dreq_ready;
    kun_drsp_t drsp;
    logic      freq_ready;
    kun_frsp_t frsp;
  } trail_in_t;

  // ---------------------------------------------------------------------------
  // Requests toward the comparator
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        dreq_valid;
    dev_bounds_t dreq_bounds;
    kun_dreq_t   dreq;
    logic        freq_valid;
    kun_freq_t   freq;
  } lead_seen_t;

endpackage
