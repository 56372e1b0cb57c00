// =============================================================================
// kun_bus_fetch.sv
// Instruction fetch master for one set
// =============================================================================

module kun_bus_fetch
  import kun_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic                       fetch_valid_i,
    output logic                       fetch_ready_o,
    input  kun_freq_t                  fetch_req_i,
    output kun_frsp_t                  fetch_rsp_o,
    output logic                       idle_o,
    output logic      [  AXI_ID_W-1:0] axi_arid_o,
    output logic      [AXI_ADDR_W-1:0] axi_araddr_o,
    output logic      [ AXI_LEN_W-1:0] axi_arlen_o,
    output logic      [           2:0] axi_arsize_o,
    output logic      [           1:0] axi_arburst_o,
    output logic                       axi_arlock_o,
    output logic      [           3:0] axi_arcache_o,
    output logic      [           2:0] axi_arprot_o,
    output logic      [           3:0] axi_arqos_o,
    output logic                       axi_arvalid_o,
    input  logic                       axi_arready_i,
    input  logic      [  AXI_ID_W-1:0] axi_rid_i,
    input  logic      [AXI_DATA_W-1:0] axi_rdata_i,
    // Only RRESP[1] is read: SLVERR and DECERR both mean an error
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [           1:0] axi_rresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       axi_rlast_i,
    input  logic                       axi_rvalid_i,
    output logic                       axi_rready_o
);

  `include "kun_assert.svh"

  localparam int unsigned OUT_CNT_W = $clog2(AXI_MAX_OUTSTAND + 1);
  localparam logic [OUT_CNT_W-1:0] CNT_MAX = OUT_CNT_W'(AXI_MAX_OUTSTAND);

  typedef struct packed {
    logic [FETCH_ID_W-1:0] id;
    logic [PADDR_W-1:0]    addr;
  } ar_t;

  logic                      slice_ready;
  logic                      slice_valid;
  ar_t                       slice_data;
  ar_t                       ar_out;
  logic                      ar_fire;
  logic                      last_fire;
  logic      [OUT_CNT_W-1:0] count_q;
  logic      [OUT_CNT_W-1:0] count_d;
  logic                      rready_q;
  logic                      rsp_valid_q;
  kun_frsp_t                 rsp_q;
  kun_frsp_t                 rsp_d;

  // ---------------------------------------------------------------------------
  // Line requests
  // ---------------------------------------------------------------------------

  assign fetch_ready_o = enable_i && slice_ready && (count_q != CNT_MAX);
  assign slice_valid   = fetch_valid_i && fetch_ready_o;
  assign ar_fire       = slice_valid;
  assign slice_data    = '{id: fetch_req_i.id, addr: fetch_req_i.addr};

  kun_axi_slice #(
      .WIDTH($bits(ar_t))
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slice_valid),
      .in_ready_o (slice_ready),
      .in_data_i  (slice_data),
      .out_valid_o(axi_arvalid_o),
      .out_ready_i(axi_arready_i),
      .out_data_o (ar_out)
  );

  // One 64-byte line per request, marked as an instruction access
  assign axi_arid_o    = AXI_ID_W'(ar_out.id);
  assign axi_araddr_o  = ar_out.addr;
  assign axi_arlen_o   = AXI_LEN_W'(FETCH_BEATS - 1);
  assign axi_arsize_o  = 3'd3;
  assign axi_arburst_o = 2'b01;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o  = 3'b100;
  assign axi_arqos_o   = 4'd0;

  // ---------------------------------------------------------------------------
  // Read beats
  // ---------------------------------------------------------------------------

  // The core takes every beat, so RREADY is high from the first cycle after
  // reset and each beat is registered straight to the response port.
  assign axi_rready_o = rready_q;

  always_comb begin
    rsp_d       = '0;
    rsp_d.valid = axi_rvalid_i && rready_q;
    rsp_d.id    = axi_rid_i[FETCH_ID_W-1:0];
    rsp_d.data  = axi_rdata_i;
    rsp_d.last  = axi_rlast_i;
    rsp_d.err   = axi_rresp_i[1];
  end

  assign last_fire = rsp_d.valid && axi_rlast_i;

  always_comb begin
    fetch_rsp_o       = rsp_q;
    fetch_rsp_o.valid = rsp_valid_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q    <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rready_q    <= 1'b1;
      rsp_valid_q <= rsp_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q <= rsp_d;
  end

  // ---------------------------------------------------------------------------
  // Outstanding count
  // ---------------------------------------------------------------------------

  always_comb begin
    count_d = count_q;
    if (ar_fire && !last_fire) begin
      count_d = count_q + 1'b1;
    end else if (!ar_fire && last_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign idle_o = (count_q == '0) && !rsp_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(ar_valid_held, (axi_arvalid_o && !axi_arready_i) |=> axi_arvalid_o, clk_i, rst_ni)

  `KUN_ASSERT(ar_payload_stable, (axi_arvalid_o && !axi_arready_i) |=> $stable(ar_out), clk_i,
              rst_ni)

  `KUN_ASSERT(count_bounded, count_q <= CNT_MAX, clk_i, rst_ni)

  `KUN_ASSERT(no_beat_unasked, last_fire |-> (count_q != '0), clk_i, rst_ni)

  `KUN_ASSERT(rid_in_range, (axi_rvalid_i && rready_q) |-> (axi_rid_i[AXI_ID_W-1:FETCH_ID_W] == '0),
              clk_i, rst_ni)

endmodule
