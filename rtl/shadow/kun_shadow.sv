// =============================================================================
// kun_shadow.sv
// Shadow architectural state with first-write detection
// =============================================================================

module kun_shadow
  import kun_pkg::*;
#(
    parameter int unsigned SHADOW_CSRS = NUM_CSR,
    localparam int unsigned SHADOW_ENTRIES = NUM_INT + NUM_FP + SHADOW_CSRS
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  kun_mode_e                                            mode_i,
    input  kun_rec_lanes_t                                       rec_i,
    input  kun_epoch_t         [NUM_LANES-1:0]                   rec_epoch_i,
    output kun_undo_wr_lanes_t                                   undo_wr_o,
    input  logic               [NUM_LANES-1:0][SHADOW_IDX_W-1:0] rd_idx_i,
    output logic               [NUM_LANES-1:0][  ECC_CODE_W-1:0] rd_code_o,
    input  kun_rest_wr_lanes_t                                   wr_i,
    input  logic                                                 init_i,
    input  logic               [     XLEN-1:0]                   entry_pc_i,
    input  logic                                                 pc_load_i,
    input  logic               [     XLEN-1:0]                   pc_i,
    output logic               [     XLEN-1:0]                   pc_o,
    output kun_err_t                                             err_o,
    output logic                                                 ecc_corrected_o
);

  `include "kun_assert.svh"

  typedef logic [ECC_CODE_W-1:0] code_t;
  typedef logic [SHADOW_ENTRIES-1:0] entry_vec_t;

  localparam logic [SHADOW_IDX_W-1:0] LAST_ENTRY = SHADOW_IDX_W'(SHADOW_ENTRIES - 1);

  // ---------------------------------------------------------------------------
  // Stage 1: encode and index decode
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    logic                    restore;
    kun_epoch_t              epoch;
    logic [SHADOW_IDX_W-1:0] idx;
    entry_vec_t              select;
    code_t                   code;
  } write_t;

  write_t [NUM_LANES-1:0] stage_d;
  write_t [NUM_LANES-1:0] stage_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_stage

    logic  [        XLEN-1:0] data;
    logic  [SHADOW_IDX_W-1:0] idx;
    code_t                    code;
    logic                     record;

    // Restore writes only arrive while both cores are halted, so they take
    // the lane ahead of a record without any hold-off.
    assign record = rec_i[lane].valid & rec_i[lane].shadow_hit;
    assign data   = wr_i[lane].valid ? wr_i[lane].data : rec_i[lane].wdata;
    assign idx    = wr_i[lane].valid ? wr_i[lane].idx : rec_i[lane].shadow_idx;

    kun_secded72_enc u_enc (
        .data_i(data),
        .code_o(code)
    );

    always_comb begin
      stage_d[lane].valid   = (wr_i[lane].valid | record) & (idx <= LAST_ENTRY);
      stage_d[lane].restore = wr_i[lane].valid;
      stage_d[lane].epoch   = rec_epoch_i[lane];
      stage_d[lane].idx     = idx;
      stage_d[lane].select  = '0;
      stage_d[lane].code    = code;
      for (int entry = 0; entry < SHADOW_ENTRIES; entry++) begin
        stage_d[lane].select[entry] = idx == SHADOW_IDX_W'(entry);
      end
    end

  end

  // Init discards records still in the stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (init_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: first-write detection
  // ---------------------------------------------------------------------------

  // The written vector belongs to one epoch, the epoch of the youngest record
  // write seen. A write in any other epoch starts a new vector. The vector is
  // also dropped by init, the PC load and restore writes, because a rollback
  // reopens the target epoch with an empty dirty vector under the same
  // identifier.

  entry_vec_t                 written_q;
  entry_vec_t                 written_d;
  kun_epoch_t                 written_epoch_q;
  kun_epoch_t                 written_epoch_d;
  logic                       written_valid_q;
  logic                       written_valid_d;
  logic       [NUM_LANES-1:0] record_wr;
  logic       [NUM_LANES-1:0] first;

  logic       [NUM_LANES-1:0] seen;
  logic       [NUM_LANES-1:0] current;

  assign record_wr[0] = stage_q[0].valid & ~stage_q[0].restore;
  assign record_wr[1] = stage_q[1].valid & ~stage_q[1].restore;

  // Lane 1 is checked against the registered vector and lane 0's write in
  // parallel, rather than through the updated vector, to keep the path short.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      seen[lane]    = |(written_q & stage_q[lane].select);
      current[lane] = written_valid_q & (written_epoch_q == stage_q[lane].epoch);
    end

    first[0] = !(current[0] && seen[0]);
    if (record_wr[0]) begin
      first[1] = !((stage_q[1].epoch == stage_q[0].epoch) &&
                   ((current[0] && seen[1]) || (stage_q[0].idx == stage_q[1].idx)));
    end else begin
      first[1] = !(current[1] && seen[1]);
    end
  end

  always_comb begin
    entry_vec_t base;
    logic       restart;

    base            = '0;
    restart         = 1'b0;
    written_d       = written_q;
    written_epoch_d = written_epoch_q;
    written_valid_d = written_valid_q;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (record_wr[lane]) begin
        restart = !written_valid_d || (written_epoch_d != stage_q[lane].epoch);
        base = restart ? '0 : written_d;
        written_d = base | stage_q[lane].select;
        written_epoch_d = stage_q[lane].epoch;
        written_valid_d = 1'b1;
      end
    end

    if (init_i || pc_load_i || stage_q[0].restore || stage_q[1].restore) begin
      written_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q       <= '0;
      written_epoch_q <= '0;
      written_valid_q <= 1'b0;
    end else begin
      written_q       <= written_d;
      written_epoch_q <= written_epoch_d;
      written_valid_q <= written_valid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry array
  // ---------------------------------------------------------------------------

  // The array is cut into column slices of the code word. Every slice holds
  // all entries with their write lanes and registers its own read ports, so
  // a slice can be laid out alone.

  localparam int unsigned SLICES = 3;
  localparam int unsigned SLICE_W = ECC_CODE_W / SLICES;

  logic       [   NUM_LANES-1:0]                   lane_valid;
  logic       [   NUM_LANES-1:0][SHADOW_IDX_W-1:0] lane_idx;
  entry_vec_t [   NUM_LANES-1:0]                   lane_entry;
  code_t      [   NUM_LANES-1:0]                   undo_code;
  code_t      [   NUM_LANES-1:0]                   rd_code;
  code_t                                           scrub_read;

  // Scrub pipeline, set below
  logic       [SHADOW_IDX_W-1:0]                   scrub_ptr_q;
  logic                                            scrub_check_valid_q;
  logic       [SHADOW_IDX_W-1:0]                   scrub_check_idx_q;
  logic                                            scrub_single_q;
  code_t                                           scrub_code_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_valid[lane] = stage_q[lane].valid;
    assign lane_idx[lane]   = stage_q[lane].idx;
    assign lane_entry[lane] = stage_q[lane].select;
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice

    logic [NUM_LANES-1:0][SLICE_W-1:0] wr_code;
    logic [NUM_LANES-1:0][SLICE_W-1:0] old_code;
    logic [NUM_LANES-1:0][SLICE_W-1:0] rd_part;

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assign wr_code[lane] = stage_q[lane].code[slice*SLICE_W+:SLICE_W];
      assign undo_code[lane][slice*SLICE_W+:SLICE_W] = old_code[lane];
      assign rd_code[lane][slice*SLICE_W+:SLICE_W] = rd_part[lane];
    end

    kun_shadow_array #(
        .SHADOW_CSRS(SHADOW_CSRS),
        .SLICE_BASE (slice * SLICE_W),
        .SLICE_W    (SLICE_W)
    ) u_array (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_i        (init_i),
        .wr_valid_i    (lane_valid),
        .wr_idx_i      (lane_idx),
        .wr_select_i   (lane_entry),
        .wr_code_i     (wr_code),
        .old_code_o    (old_code),
        .rd_idx_i      (rd_idx_i),
        .rd_code_o     (rd_part),
        .scrub_ptr_i   (scrub_ptr_q),
        .scrub_read_o  (scrub_read[slice*SLICE_W+:SLICE_W]),
        .scrub_valid_i (scrub_check_valid_q),
        .scrub_single_i(scrub_single_q),
        .scrub_idx_i   (scrub_check_idx_q),
        .scrub_code_i  (scrub_code_q[slice*SLICE_W+:SLICE_W])
    );

  end

  assign rd_code_o = rd_code;

  // ---------------------------------------------------------------------------
  // Undo writes
  // ---------------------------------------------------------------------------

  // The old code word is registered in the array slices beside these fields.
  typedef struct packed {
    logic                    valid;
    kun_epoch_t              epoch;
    logic [SHADOW_IDX_W-1:0] idx;
  } undo_head_t;

  undo_head_t [NUM_LANES-1:0] undo_q;
  undo_head_t [NUM_LANES-1:0] undo_d;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      undo_d[lane].valid = record_wr[lane] & first[lane] & (mode_i == MODE_ROLLBACK) & ~init_i;
      undo_d[lane].epoch = stage_q[lane].epoch;
      undo_d[lane].idx   = stage_q[lane].idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undo_q <= '0;
    end else begin
      undo_q <= undo_d;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_undo
    assign undo_wr_o[lane].valid = undo_q[lane].valid;
    assign undo_wr_o[lane].epoch = undo_q[lane].epoch;
    assign undo_wr_o[lane].idx   = undo_q[lane].idx;
    assign undo_wr_o[lane].code  = undo_code[lane];
  end

  // ---------------------------------------------------------------------------
  // PC
  // ---------------------------------------------------------------------------

  logic [XLEN-1:0] pc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
    end else if (init_i) begin
      pc_q <= entry_pc_i;
    end else if (pc_load_i) begin
      pc_q <= pc_i;
    end else if (rec_i[1].valid && rec_i[1].last) begin
      pc_q <= rec_i[1].next_pc;
    end else if (rec_i[0].valid && rec_i[0].last) begin
      pc_q <= rec_i[0].next_pc;
    end
  end

  assign pc_o = pc_q;

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------

  // One entry is read per cycle, checked in the next and written back in the
  // one after. A write to the entry in any of these cycles drops the scrub of
  // it, and the write-back also waits for an idle write port.

  logic                          loaded_q;
  logic                          scrub_read_valid_q;
  logic       [SHADOW_IDX_W-1:0] scrub_read_idx_q;
  logic                          scrub_double_q;
  code_t                         scrub_fixed;
  logic                          scrub_single;
  logic                          scrub_double;
  entry_vec_t                    lane_select;
  logic                          scrub_hit;
  logic                          port_idle;
  logic                          scrub_write;
  entry_vec_t                    poison_q;
  entry_vec_t                    poison_d;
  logic                          poison_new;

  always_comb begin
    lane_select = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (stage_q[lane].valid) begin
        lane_select |= stage_q[lane].select;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q            <= 1'b0;
      scrub_ptr_q         <= '0;
      scrub_read_valid_q  <= 1'b0;
      scrub_read_idx_q    <= '0;
      scrub_check_valid_q <= 1'b0;
      scrub_check_idx_q   <= '0;
      scrub_single_q      <= 1'b0;
      scrub_double_q      <= 1'b0;
    end else begin
      if (init_i) begin
        loaded_q <= 1'b1;
      end
      scrub_ptr_q         <= (scrub_ptr_q == LAST_ENTRY) ? '0 : scrub_ptr_q + 1'b1;
      scrub_read_valid_q  <= loaded_q & ~init_i & ~lane_select[scrub_ptr_q];
      scrub_read_idx_q    <= scrub_ptr_q;
      scrub_check_valid_q <= scrub_read_valid_q & ~init_i & ~lane_select[scrub_read_idx_q];
      scrub_check_idx_q   <= scrub_read_idx_q;
      scrub_single_q      <= scrub_single;
      scrub_double_q      <= scrub_double;
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_code_q <= scrub_fixed;
  end

  kun_secded72_dec u_scrub_dec (
      .code_i      (scrub_read),
      .data_o      (),
      .code_o      (scrub_fixed),
      .single_err_o(scrub_single),
      .double_err_o(scrub_double)
  );

  assign scrub_hit = scrub_check_valid_q & ~init_i & ~lane_select[scrub_check_idx_q];
  assign port_idle = ~(stage_q[0].valid & stage_q[1].valid);
  assign scrub_write = scrub_hit & scrub_single_q & port_idle;
  assign ecc_corrected_o = scrub_write;

  // Poison: set by an uncorrectable scrub, cleared by any full write
  always_comb begin
    poison_d   = poison_q & ~lane_select;
    poison_new = 1'b0;
    if (init_i) begin
      poison_d = '0;
    end else if (scrub_hit && scrub_double_q) begin
      poison_new = !poison_q[scrub_check_idx_q];
      poison_d[scrub_check_idx_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
    end else begin
      poison_q <= poison_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  kun_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q       <= '0;
      err_q.valid <= poison_new;
      if (poison_new) begin
        err_q.cause <= ERR_SHADOW_ECC;
        err_q.field <= FLD_NONE;
        err_q.epoch <= written_epoch_q;
        err_q.addr  <= PADDR_W'(scrub_check_idx_q);
      end
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic same_entry_undo;
  logic same_entry_split;

  assign same_entry_undo = undo_q[0].valid & undo_q[1].valid &
      (undo_q[0].idx == undo_q[1].idx) & (undo_q[0].epoch == undo_q[1].epoch);
  assign same_entry_split = record_wr[0] & record_wr[1] &
      (stage_q[0].epoch != stage_q[1].epoch) & (stage_q[0].idx == stage_q[1].idx);

  `KUN_ASSERT(one_first_write_per_entry, !same_entry_undo, clk_i, rst_ni)

  `KUN_ASSERT(undo_only_in_rollback, (undo_q[0].valid || undo_q[1].valid) |-> ($past(mode_i)
                                     == MODE_ROLLBACK), clk_i, rst_ni)

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check
    `KUN_ASSERT(
        record_index_in_range,
        (rec_i[lane].valid && rec_i[lane].shadow_hit) |-> (rec_i[lane].shadow_idx <= LAST_ENTRY),
        clk_i, rst_ni)

    `KUN_ASSERT(restore_index_in_range, wr_i[lane].valid |-> (wr_i[lane].idx <= LAST_ENTRY), clk_i,
                rst_ni)
  end

  `KUN_ASSERT(scrub_pointer_in_range, scrub_ptr_q <= LAST_ENTRY, clk_i, rst_ni)

  // Rollback
  `KUN_ASSERT(restore_while_halted,
              !((wr_i[0].valid || wr_i[1].valid) && (rec_i[0].valid || rec_i[1].valid)), clk_i,
              rst_ni)

  `KUN_ASSERT(reopened_epoch_clean,
              (pc_load_i || stage_q[0].restore || stage_q[1].restore) |=> !written_valid_q, clk_i,
              rst_ni)

  `KUN_ASSERT(scrub_not_with_record, scrub_write |-> !lane_select[scrub_check_idx_q], clk_i, rst_ni)

  `KUN_COVER(boundary_between_lanes, same_entry_split, clk_i, rst_ni)

  `KUN_COVER(scrub_corrected, scrub_write, clk_i, rst_ni)

endmodule
