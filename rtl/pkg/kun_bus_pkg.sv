// =============================================================================
// kun_bus_pkg.sv
// Bus unit channel records, identifiers and states
// =============================================================================

package kun_bus_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Data master channels
  // ---------------------------------------------------------------------------

  // The top identifier bit marks the atomic engine's reads and writes
  localparam logic [AXI_ID_W-1:0] ATOMIC_ID = AXI_ID_W'(8);

  // AR or AW request
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PADDR_W-1:0]  addr;
    logic [2:0]          beats_m1;
    kun_size_e           size;
    logic                lock;
    logic                device;
  } kun_bus_addr_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } kun_bus_wdata_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
  } kun_bus_rbeat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } kun_bus_bbeat_t;

  // Offset and size of each outstanding load, indexed by its id
  typedef struct packed {
    logic [2:0] offset;
    kun_size_e  size;
  } kun_bus_load_info_t;

  // ---------------------------------------------------------------------------
  // Split-mode front
  // ---------------------------------------------------------------------------

  // Request after the device lookup, with store data already in its lanes
  typedef struct packed {
    kun_dop_e              op;
    logic [DATA_ID_W-1:0]  id;
    logic [PADDR_W-1:0]    addr;
    kun_size_e             size;
    logic [XLEN-1:0]       data;
    kun_amo_e              amo;
    logic                  device;
    logic                  fence_writes;
    logic [AXI_DATA_W-1:0] lane_data;
    logic [AXI_STRB_W-1:0] lane_strb;
  } kun_bus_stage_t;

  // ---------------------------------------------------------------------------
  // Fetch master
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [FETCH_ID_W-1:0] id;
    logic [PADDR_W-1:0]    addr;
  } kun_bus_fetch_ar_t;

  // ---------------------------------------------------------------------------
  // Atomic engine
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    AT_IDLE     = 4'd0,
    AT_DECODE   = 4'd1,
    AT_READ     = 4'd2,
    AT_RWAIT    = 4'd3,
    AT_ALU      = 4'd4,
    AT_ALU_HIGH = 4'd5,
    AT_SELECT   = 4'd6,
    AT_WRITE    = 4'd7,
    AT_WDATA    = 4'd8,
    AT_BWAIT    = 4'd9,
    AT_DONE     = 4'd10
  } kun_bus_atomic_state_e;

endpackage
