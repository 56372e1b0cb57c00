// =============================================================================
// kun_axi_slice.sv
// Full-throughput register slice for one channel
// =============================================================================

`include "kun_assert.svh"

module kun_axi_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,
    input  logic             drop_i,
    output logic             skid_valid_o,
    output logic [WIDTH-1:0] skid_data_o
);

  logic             out_valid_q;
  logic             out_valid_d;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] out_data_d;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic [WIDTH-1:0] skid_data_d;
  logic             in_ready_q;
  logic             in_fire;
  logic             out_load;

  // ---------------------------------------------------------------------------
  // Output and skid registers
  // ---------------------------------------------------------------------------

  // Input ready comes straight from a flop, so there is no combinational path
  // from out_ready_i, and it stays low in reset. The output data is reset too,
  // because it often drives a port that must read zero in reset.
  assign in_ready_o   = in_ready_q;
  assign out_valid_o  = out_valid_q;
  assign out_data_o   = out_data_q;
  assign skid_valid_o = skid_valid_q;
  assign skid_data_o  = skid_data_q;

  assign in_fire      = in_valid_i & in_ready_q;
  assign out_load     = out_ready_i | ~out_valid_q;

  always_comb begin
    out_valid_d  = out_valid_q;
    out_data_d   = out_data_q;
    skid_valid_d = skid_valid_q;
    skid_data_d  = skid_data_q;

    // A dropped skid entry was never presented, so it leaves without a
    // handshake. The output entry is never dropped.
    if (out_load) begin
      // Skid entry is older than anything arriving, and the input is not
      // ready while it is full.
      out_valid_d  = (skid_valid_q & ~drop_i) | in_fire;
      skid_valid_d = 1'b0;
      if (skid_valid_q && !drop_i) begin
        out_data_d = skid_data_q;
      end else if (in_fire) begin
        out_data_d = in_data_i;
      end
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
      skid_data_d  = in_data_i;
    end else if (drop_i) begin
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_data_q   <= '0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      out_data_q   <= out_data_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= ~skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    skid_data_q <= skid_data_d;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(in_valid_held, (in_valid_i && !in_ready_o) |=> in_valid_i, clk_i, rst_ni)

  `KUN_ASSERT(in_data_stable, (in_valid_i && !in_ready_o) |=> $stable(in_data_i), clk_i, rst_ni)

  `KUN_ASSERT(out_valid_held, (out_valid_o && !out_ready_i) |=> out_valid_o, clk_i, rst_ni)

  `KUN_ASSERT(out_data_stable, (out_valid_o && !out_ready_i) |=> $stable(out_data_o), clk_i, rst_ni)

  `KUN_ASSERT(skid_only_behind_output, skid_valid_q |-> out_valid_q, clk_i, rst_ni)

  `KUN_ASSERT(no_accept_when_skid_full, skid_valid_q |-> !in_ready_o, clk_i, rst_ni)

  `KUN_COVER(skid_used, skid_valid_q, clk_i, rst_ni)

  `KUN_COVER(skid_dropped, drop_i && skid_valid_q, clk_i, rst_ni)

  `KUN_COVER(pass_through_full_rate, in_valid_i && in_ready_o && out_valid_o && out_ready_i, clk_i,
             rst_ni)

endmodule
