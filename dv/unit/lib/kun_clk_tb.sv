// =============================================================================
// kun_clk_tb.sv
// Test harness for clock gate, synchronizers and reset sync
// =============================================================================

module kun_clk_tb (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       en_i,
    input  logic       test_en_i,
    output logic       gated_clk_o,
    output logic [7:0] gated_count_o,
    input  logic [3:0] sync_data_i,
    output logic [3:0] sync_data_o,
    input  logic       async_rst_ni,
    output logic       sync_rst_no
);

  kun_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i),
      .clk_o    (gated_clk_o)
  );

  // Edge counter on the gated clock
  always_ff @(posedge gated_clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_count_o <= '0;
    end else begin
      gated_count_o <= gated_count_o + 1'b1;
    end
  end

  kun_sync #(
      .WIDTH      (4),
      .RESET_VALUE(4'hA)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(sync_data_i),
      .data_o(sync_data_o)
  );

  kun_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(async_rst_ni),
      .rst_no(sync_rst_no)
  );

endmodule
