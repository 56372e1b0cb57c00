// =============================================================================
// kun_sram.sv
// One-port RAM wrapper with power states
// =============================================================================

`include "kun_assert.svh"

module kun_sram
  import kun_pkg::*;
#(
    parameter int unsigned WORDS    = UNDO_WORDS,
    parameter int unsigned WIDTH    = ECC_CODE_W,
    parameter int unsigned WAKE_RET = 4,
    parameter int unsigned WAKE_OFF = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  kun_pwr_e                     pwr_req_i,
    output kun_pwr_e                     pwr_state_o,
    output kun_pwr_e                     pwr_supply_o,
    input  logic                         req_i,
    input  logic                         we_i,
    input  logic     [$clog2(WORDS)-1:0] addr_i,
    input  logic     [        WIDTH-1:0] wdata_i,
    output logic     [        WIDTH-1:0] rdata_o,
    output logic                         access_err_o
);

  localparam int unsigned WAKE_MAX = (WAKE_OFF > WAKE_RET) ? WAKE_OFF : WAKE_RET;
  localparam int unsigned WAKE_W = $clog2(WAKE_MAX + 1);
  localparam logic [WAKE_W-1:0] WAKE_RET_LAST = WAKE_W'(WAKE_RET - 1);
  localparam logic [WAKE_W-1:0] WAKE_OFF_LAST = WAKE_W'(WAKE_OFF - 1);

  // Reads outside the active state and reads of contents lost in the off
  // state return this pattern.
  localparam logic [WIDTH-1:0] GARBAGE = '1;

  // ---------------------------------------------------------------------------
  // Power state
  // ---------------------------------------------------------------------------

  // Moving down takes effect on the next edge. Moving up climbs one state at a
  // time, WAKE_OFF cycles from off to retention and WAKE_RET cycles from
  // retention to active, and a lower request during a wake cancels it.

  kun_pwr_e              pwr_state_q;
  kun_pwr_e              pwr_state_d;
  logic     [WAKE_W-1:0] wake_cnt_q;
  logic     [WAKE_W-1:0] wake_cnt_d;
  logic                  active;
  logic                  wake_step_done;

  assign wake_step_done = (pwr_state_q == PWR_OFF) ? (wake_cnt_q == WAKE_OFF_LAST) :
      (wake_cnt_q == WAKE_RET_LAST);

  always_comb begin
    pwr_state_d = pwr_state_q;
    wake_cnt_d  = '0;

    if (pwr_req_i < pwr_state_q) begin
      pwr_state_d = pwr_req_i;
    end else if (pwr_req_i > pwr_state_q) begin
      if (wake_step_done) begin
        pwr_state_d = (pwr_state_q == PWR_OFF) ? PWR_RETENTION : PWR_ACTIVE;
      end else begin
        wake_cnt_d = wake_cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwr_state_q <= PWR_OFF;
      wake_cnt_q  <= '0;
    end else begin
      pwr_state_q <= pwr_state_d;
      wake_cnt_q  <= wake_cnt_d;
    end
  end

  assign pwr_state_o = pwr_state_q;
  assign active      = pwr_state_q == PWR_ACTIVE;

  // Supply level
  // The supply is raised one level at the start of each wake step, so it has
  // the whole wake to settle before the state follows, and it falls with the
  // state.

  kun_pwr_e pwr_supply_q;
  kun_pwr_e pwr_supply_d;

  always_comb begin
    pwr_supply_d = pwr_state_d;
    if (pwr_req_i > pwr_state_d) begin
      pwr_supply_d = (pwr_state_d == PWR_OFF) ? PWR_RETENTION : PWR_ACTIVE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwr_supply_q <= PWR_OFF;
    end else begin
      pwr_supply_q <= pwr_supply_d;
    end
  end

  assign pwr_supply_o = pwr_supply_q;

  // Access outside the active state
  assign access_err_o = req_i & ~active;

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------

`ifdef KUN_SRAM_MACRO
  localparam bit USE_MACRO = (WORDS <= 128) && (WIDTH > 64) && (WIDTH <= 72);

  if (!USE_MACRO && WORDS * WIDTH > 4096) begin : g_no_macro
    $error("kun_sram: no macro tiling for this shape");
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro

    // The fakeram macros have no power pins, so the power state exists only in
    // this wrapper and contents survive the off state on this path. The check
    // bits take a fakeram7_256x32, because the narrower fakeram_512x8 can fall
    // between the power straps and cannot be joined to the grid.

    localparam int unsigned LOW_W = 64;
    localparam int unsigned HIGH_W = 32;
    localparam int unsigned LOW_ADDR_W = 7;
    localparam int unsigned HIGH_ADDR_W = 8;

    logic              enable;
    logic [ LOW_W-1:0] low_rdata;
    logic [HIGH_W-1:0] high_rdata;
    logic [HIGH_W-1:0] high_wdata;
    logic              garbage_q;

    assign enable     = req_i & active;
    assign high_wdata = HIGH_W'(wdata_i[WIDTH-1:LOW_W]);

    fakeram7_128x64 u_low (
        .clk    (clk_i),
        .ce_in  (enable),
        .we_in  (we_i),
        .addr_in(LOW_ADDR_W'(addr_i)),
        .wd_in  (wdata_i[LOW_W-1:0]),
        .rd_out (low_rdata)
    );

    fakeram7_256x32 u_high (
        .clk    (clk_i),
        .ce_in  (enable),
        .we_in  (we_i),
        .addr_in(HIGH_ADDR_W'(addr_i)),
        .wd_in  (high_wdata),
        .rd_out (high_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        garbage_q <= 1'b0;
      end else if (req_i && !we_i) begin
        garbage_q <= ~active;
      end
    end

    assign rdata_o = garbage_q ? GARBAGE : {high_rdata[WIDTH-LOW_W-1:0], low_rdata};

  end else begin : g_flop

    // Contents are set to all ones on every cycle spent off, which stands in
    // for the loss of state. Writes outside the active state are dropped. The
    // array is public so that testbenches can inject upsets into it.

    logic [WORDS-1:0][WIDTH-1:0] mem_q  /* verilator public_flat_rw */;
    logic [WIDTH-1:0]            rdata_q;

    always_ff @(posedge clk_i) begin
      if (pwr_state_q == PWR_OFF) begin
        mem_q <= {WORDS{GARBAGE}};
      end else if (req_i && we_i && active) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= (active && 32'(addr_i) < WORDS) ? mem_q[addr_i] : GARBAGE;
      end
    end

    assign rdata_o = rdata_q;

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(wake_latency_nonzero, (WAKE_RET >= 1) && (WAKE_OFF >= 1))

  `KUN_ASSERT(access_while_active, req_i |-> active, clk_i, rst_ni)

  `KUN_ASSERT(address_in_range, req_i |-> (32'(addr_i) < WORDS), clk_i, rst_ni)

  `KUN_ASSERT(request_valid, pwr_req_i inside {PWR_OFF, PWR_RETENTION, PWR_ACTIVE}, clk_i, rst_ni)

  `KUN_ASSERT(state_valid, pwr_state_q inside {PWR_OFF, PWR_RETENTION, PWR_ACTIVE}, clk_i, rst_ni)

  `KUN_ASSERT(wake_one_step,
              (pwr_state_d > pwr_state_q) |-> (pwr_state_d == kun_pwr_e'(pwr_state_q + 1'b1)),
              clk_i, rst_ni)

  `KUN_ASSERT(state_within_supply, pwr_state_q <= pwr_supply_q, clk_i, rst_ni)

  `KUN_ASSERT(supply_one_step,
              (pwr_supply_d > pwr_supply_q) |-> (pwr_supply_d == kun_pwr_e'(pwr_supply_q + 1'b1)),
              clk_i, rst_ni)

  `KUN_ASSERT(supply_before_wake, (pwr_state_d > pwr_state_q) |-> (pwr_supply_q == pwr_state_d),
              clk_i, rst_ni)

  `KUN_COVER(woke_from_off, (pwr_state_q == PWR_RETENTION) && ($past(pwr_state_q) == PWR_OFF),
             clk_i, rst_ni)

  `KUN_COVER(woke_from_retention, $rose(active), clk_i, rst_ni)

endmodule
