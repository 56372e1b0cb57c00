// =============================================================================
// kun_ingress_pkg.sv
// Ingress request and skew-line records
// =============================================================================

package kun_ingress_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Leading data requests
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      device;
    kun_dreq_t req;
  } kun_ingress_lead_req_t;

  // ---------------------------------------------------------------------------
  // Skew lines toward the trailing core
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      dreq_ready;
    kun_drsp_t drsp;
    logic      freq_ready;
    kun_frsp_t frsp;
  } kun_ingress_trail_in_t;

  // ---------------------------------------------------------------------------
  // Requests toward the comparator
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      dreq_valid;
    kun_dreq_t dreq;
    logic      freq_valid;
    kun_freq_t freq;
  } kun_ingress_lead_seen_t;

endpackage
