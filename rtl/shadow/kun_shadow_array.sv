// =============================================================================
// kun_shadow_array.sv
// Column slice of the shadow entry array
// =============================================================================

module kun_shadow_array
  import kun_pkg::*;
  import kun_ecc_pkg::*;
#(
    parameter  int unsigned SHADOW_CSRS    = NUM_CSR,
    parameter  int unsigned SLICE_BASE     = 0,
    parameter  int unsigned SLICE_W        = ECC_CODE_W / 3,
    localparam int unsigned SHADOW_ENTRIES = NUM_INT + NUM_FP + SHADOW_CSRS
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        init_i,
    input  logic [   NUM_LANES-1:0]                     wr_valid_i,
    input  logic [   NUM_LANES-1:0][  SHADOW_IDX_W-1:0] wr_idx_i,
    input  logic [   NUM_LANES-1:0][SHADOW_ENTRIES-1:0] wr_select_i,
    input  logic [   NUM_LANES-1:0][       SLICE_W-1:0] wr_code_i,
    output logic [   NUM_LANES-1:0][       SLICE_W-1:0] old_code_o,
    input  logic [   NUM_LANES-1:0][  SHADOW_IDX_W-1:0] rd_idx_i,
    output logic [   NUM_LANES-1:0][       SLICE_W-1:0] rd_code_o,
    input  logic [SHADOW_IDX_W-1:0]                     scrub_ptr_i,
    output logic [     SLICE_W-1:0]                     scrub_read_o,
    input  logic                                        scrub_valid_i,
    input  logic                                        scrub_single_i,
    input  logic [SHADOW_IDX_W-1:0]                     scrub_idx_i,
    input  logic [     SLICE_W-1:0]                     scrub_code_i
);

  `include "kun_assert.svh"

  typedef logic [SLICE_W-1:0] part_t;
  typedef logic [SHADOW_ENTRIES-1:0] entry_vec_t;

  localparam logic [SHADOW_IDX_W-1:0] LAST_ENTRY = SHADOW_IDX_W'(SHADOW_ENTRIES - 1);

  // Entry state at lockstep entry: zero registers, listed CSRs at reset. A
  // slice keeps only its own bits of each code word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic part_t entry_part(input int unsigned entry);
    logic [      XLEN-1:0] data;
    logic [ECC_CODE_W-1:0] code;
    data = '0;
    if (entry >= SHADOW_CSR_BASE) begin
      data = CSR_RESET[entry-SHADOW_CSR_BASE];
    end
    code = {secded72_check(data), data};
    return code[SLICE_BASE+:SLICE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Entry storage
  // ---------------------------------------------------------------------------

  part_t      [SHADOW_ENTRIES-1:0] entry_q  /* verilator public_flat_rw */;
  part_t      [SHADOW_ENTRIES-1:0] entry_d;
  entry_vec_t                      scrub_select;
  logic                            scrub_write;

  // The scrub write-back needs a port left idle by the record lanes. A lane
  // write to the scrubbed entry or an init takes priority below anyway.
  assign scrub_write = scrub_valid_i & scrub_single_i & ~(wr_valid_i[0] & wr_valid_i[1]);

  always_comb begin
    scrub_select = '0;
    scrub_select[scrub_idx_i] = 1'b1;
  end

  // Lane 1 is younger and wins a same-entry write
  always_comb begin
    entry_d = entry_q;
    for (int entry = 0; entry < SHADOW_ENTRIES; entry++) begin
      if (init_i) begin
        entry_d[entry] = entry_part(entry);
      end else if (wr_valid_i[1] && wr_select_i[1][entry]) begin
        entry_d[entry] = wr_code_i[1];
      end else if (wr_valid_i[0] && wr_select_i[0][entry]) begin
        entry_d[entry] = wr_code_i[0];
      end else if (scrub_write && scrub_select[entry]) begin
        entry_d[entry] = scrub_code_i;
      end
    end
  end

  // Data array without reset: init loads every entry before it is used.
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // ---------------------------------------------------------------------------
  // Old value for the undo write
  // ---------------------------------------------------------------------------

  part_t [NUM_LANES-1:0] old_code;
  part_t [NUM_LANES-1:0] old_code_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      old_code[lane] = '0;
      for (int entry = 0; entry < SHADOW_ENTRIES; entry++) begin
        old_code[lane] |= entry_q[entry] & {SLICE_W{wr_select_i[lane][entry]}};
      end
    end

    // Lane 1 sees a same-cycle lane 0 write to its entry, even across a
    // boundary that falls between the lanes.
    if (wr_valid_i[0] && wr_valid_i[1] && wr_idx_i[0] == wr_idx_i[1]) begin
      old_code[1] = wr_code_i[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_code_q <= '0;
    end else begin
      old_code_q <= old_code;
    end
  end

  assign old_code_o = old_code_q;

  // ---------------------------------------------------------------------------
  // Restore and scrub reads
  // ---------------------------------------------------------------------------

  part_t [NUM_LANES-1:0] rd_code_q;
  part_t                 scrub_read_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rd_code_q[lane] <= entry_q[rd_idx_i[lane]];
    end
    scrub_read_q <= entry_q[scrub_ptr_i];
  end

  assign rd_code_o    = rd_code_q;
  assign scrub_read_o = scrub_read_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(slice_in_code_word, (SLICE_W > 0) && (SLICE_BASE + SLICE_W <= ECC_CODE_W))

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check
    `KUN_ASSERT(write_select_one_hot, wr_valid_i[lane] |-> $onehot(wr_select_i[lane]), clk_i,
                rst_ni)
  end

  `KUN_ASSERT(scrub_index_in_range, scrub_valid_i |-> (scrub_idx_i <= LAST_ENTRY), clk_i, rst_ni)

endmodule
