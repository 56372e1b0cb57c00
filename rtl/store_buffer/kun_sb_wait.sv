// =============================================================================
// kun_sb_wait.sv
// Drain-point wait for older stores
// =============================================================================

`include "kun_assert.svh"

module kun_sb_wait
  import kun_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  kun_sb_wait_t                                 wait_i,
    input  logic         [DEPTH-1:0]                     entry_valid_i,
    input  logic         [DEPTH-1:0]                     entry_device_i,
    input  logic         [DEPTH-1:0][SB_ADDR_CODE_W-1:0] entry_addr_i,
    input  logic                                         empty_i,
    output logic                                         clear_o
);

  // ---------------------------------------------------------------------------
  // Word wait
  // ---------------------------------------------------------------------------

  // The word compare takes two registered stages. Its result is used only
  // while the request is unchanged across both, so a clear never answers a
  // different request. The compare of each entry is registered before the
  // reduction, which keeps the reduction off the compare's cycle.

  logic         [SB_ADDR_CODE_W-1:0] probe_code;
  logic         [SB_ADDR_CODE_W-1:0] code_q;
  kun_sb_wait_t                      req_q;
  kun_sb_wait_t                      req2_q;
  logic         [         DEPTH-1:0] present;
  logic         [         DEPTH-1:0] present_q;
  logic                              word_clear;
  logic                              device_clear;

  kun_sb_addr_enc u_probe_enc (
      .addr_i(wait_i.addr[PADDR_W-1:3]),
      .code_o(probe_code)
  );

  // Distance two counts as present, because the entry may hold this word.
  for (genvar i = 0; i < DEPTH; i++) begin : g_match
    logic hit;
    logic unc;

    kun_sb_addr_match u_match (
        .stored_i       (entry_addr_i[i]),
        .probe_i        (code_q),
        .hit_o          (hit),
        .uncorrectable_o(unc)
    );

    assign present[i] = entry_valid_i[i] && (hit || unc);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q     <= '{kind: SBW_NONE, addr: '0};
      req2_q    <= '{kind: SBW_NONE, addr: '0};
      present_q <= '1;
    end else begin
      req_q     <= wait_i;
      req2_q    <= req_q;
      present_q <= present;
    end
  end

  always_ff @(posedge clk_i) begin
    code_q <= probe_code;
  end

  assign word_clear = !(|present_q) && (req_q.addr[PADDR_W-1:3] == wait_i.addr[PADDR_W-1:3]) &&
      (req2_q.addr[PADDR_W-1:3] == wait_i.addr[PADDR_W-1:3]) && (req_q.kind == SBW_WORD) &&
      (req2_q.kind == SBW_WORD);

  // ---------------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------------

  assign device_clear = !(|(entry_valid_i & entry_device_i));

  always_comb begin
    unique case (wait_i.kind)
      SBW_ALL:    clear_o = empty_i;
      SBW_DEVICE: clear_o = device_clear;
      SBW_WORD:   clear_o = word_clear;
      default:    clear_o = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_COVER(word_wait_cleared, (wait_i.kind == SBW_WORD) && clear_o, clk_i, rst_ni)

endmodule
