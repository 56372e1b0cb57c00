// =============================================================================
// kun_sb_lookup.sv
// Load forwarding lookup, load slots and responses
// =============================================================================

`include "kun_assert.svh"

module kun_sb_lookup
  import kun_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH
) (
    input  logic                                                                    clk_i,
    input  logic                                                                    rst_ni,
    input  logic                                                                    enable_i,
    input  logic                                                                    flush_i,
    input  logic                                                                    ld_valid_i,
    output logic                                                                    ld_ready_o,
    // A forwarded load needs its identifier, address and size only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kun_dreq_t                                                               ld_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kun_drsp_t                                                               ld_rsp_o,
    output logic                                                                    bus_ld_valid_o,
    input  logic                                                                    bus_ld_ready_i,
    output kun_ld_req_t                                                             bus_ld_req_o,
    input  kun_ld_rsp_t                                                             bus_ld_rsp_i,
    input  logic        [        DEPTH-1:0]                                         entry_valid_i,
    input  logic        [        DEPTH-1:0][SB_ADDR_CODE_W-1:0]                     entry_addr_i,
    input  logic        [        DEPTH-1:0][               2:0][    AXI_STRB_W-1:0] entry_strb_i,
    input  logic        [        DEPTH-1:0][    AXI_STRB_W-1:0][SB_LANE_CODE_W-1:0] entry_lane_i,
    input  kun_epoch_t  [        DEPTH-1:0]                                         entry_epoch_i,
    input  logic        [$clog2(DEPTH)-1:0]                                         position_i,
    output kun_err_t                                                                addr_err_o,
    output kun_err_t                                                                lane_err_o,
    output logic                                                                    corrected_o
);

  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned NUM_SLOT = MAX_LOADS;
  localparam int unsigned SLOT_IDX_W = DATA_ID_W;

  typedef enum logic [2:0] {
    SLOT_IDLE   = 3'd0,
    SLOT_LOOKUP = 3'd1,
    SLOT_ISSUE  = 3'd2,
    SLOT_READ   = 3'd3,
    SLOT_DONE   = 3'd4
  } slot_state_e;

  typedef logic [DEPTH-1:0] vec_t;
  typedef logic [SLOT_IDX_W-1:0] slot_t;

  // Highest set bit of a vector, one-hot, through a log-depth suffix OR
  function automatic vec_t highest(input vec_t x);
    vec_t above;
    above = x;
    for (int s = 1; s < DEPTH; s = s * 2) begin
      above = above | (above >> s);
    end
    return x & ~(above >> 1);
  endfunction

  // Lowest set bit of a vector, one-hot, through a log-depth prefix OR
  function automatic vec_t lowest(input vec_t x);
    vec_t below;
    below = x;
    for (int s = 1; s < DEPTH; s = s * 2) begin
      below = below | (below << s);
    end
    return x & ~(below << 1);
  endfunction

  function automatic logic [XLEN-1:0] size_mask(input kun_size_e size);
    unique case (size)
      SIZE_B:  return 64'h0000_0000_0000_00FF;
      SIZE_H:  return 64'h0000_0000_0000_FFFF;
      SIZE_W:  return 64'h0000_0000_FFFF_FFFF;
      default: return '1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Load slots
  // ---------------------------------------------------------------------------

  slot_state_e [NUM_SLOT-1:0]                state_q;
  slot_state_e [NUM_SLOT-1:0]                state_d;
  logic        [NUM_SLOT-1:0]                discard_q;
  logic        [NUM_SLOT-1:0]                discard_d;
  logic        [NUM_SLOT-1:0]                err_q;
  logic        [NUM_SLOT-1:0]                err_d;
  logic        [NUM_SLOT-1:0][DATA_ID_W-1:0] id_q;
  logic        [NUM_SLOT-1:0][  PADDR_W-1:0] addr_q;
  kun_size_e   [NUM_SLOT-1:0]                size_q;
  logic        [NUM_SLOT-1:0][     XLEN-1:0] snap_q;
  logic        [NUM_SLOT-1:0][     XLEN-1:0] mem_q;
  logic        [NUM_SLOT-1:0][    LANES-1:0] cover_q;

  logic        [NUM_SLOT-1:0]                free;
  logic        [NUM_SLOT-1:0]                done;
  slot_t                                     alloc_slot;
  slot_t                                     rsp_slot;
  logic                                      accept;

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      free[s] = state_q[s] == SLOT_IDLE;
      done[s] = state_q[s] == SLOT_DONE;
    end
  end

  always_comb begin
    alloc_slot = '0;
    for (int s = NUM_SLOT - 1; s >= 0; s--) begin
      if (free[s]) alloc_slot = slot_t'(s);
    end
    rsp_slot = '0;
    for (int s = NUM_SLOT - 1; s >= 0; s--) begin
      if (done[s]) rsp_slot = slot_t'(s);
    end
  end

  assign ld_ready_o = enable_i && (|free);
  assign accept     = ld_valid_i && ld_ready_o && !flush_i;

  // ---------------------------------------------------------------------------
  // Stage 0: probe encode
  // ---------------------------------------------------------------------------

  logic  [SB_ADDR_CODE_W-1:0] probe_code;
  logic                       s1_valid_q;
  slot_t                      s1_slot_q;
  logic  [SB_ADDR_CODE_W-1:0] s1_code_q;
  logic  [         LANES-1:0] s1_mask_q;

  kun_sb_addr_enc u_probe_enc (
      .addr_i(ld_req_i.addr[PADDR_W-1:3]),
      .code_o(probe_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_slot_q <= alloc_slot;
      s1_code_q <= probe_code;
      s1_mask_q <= size_strb(ld_req_i.addr[2:0], ld_req_i.size);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: address compare and voted strobes
  // ---------------------------------------------------------------------------

  vec_t                         hit;
  vec_t                         unc;
  vec_t                         younger;
  vec_t                         differ;
  logic  [LANES-1:0][DEPTH-1:0] cand;
  logic                         s2_valid_q;
  slot_t                        s2_slot_q;
  logic  [LANES-1:0]            s2_mask_q;
  logic  [LANES-1:0][DEPTH-1:0] s2_cand_q;
  vec_t                         s2_younger_q;
  vec_t                         s2_unc_q;
  vec_t                         s2_fixed_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_match
    logic hit_raw;
    logic unc_raw;

    kun_sb_addr_match u_match (
        .stored_i       (entry_addr_i[i]),
        .probe_i        (s1_code_q),
        .hit_o          (hit_raw),
        .uncorrectable_o(unc_raw)
    );

    assign hit[i] = entry_valid_i[i] && hit_raw;
    assign unc[i] = entry_valid_i[i] && unc_raw;
  end

  // Each strobe is the majority of its three copies, so one upset never moves
  // a forward.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      differ[i]  = (entry_strb_i[i][0] != entry_strb_i[i][1]) ||
                   (entry_strb_i[i][0] != entry_strb_i[i][2]);
      younger[i] = i < int'(position_i);
      for (int b = 0; b < LANES; b++) begin
        cand[b][i] = hit[i] && s1_mask_q[b] &&
                     ((entry_strb_i[i][0][b] && entry_strb_i[i][1][b]) ||
                      (entry_strb_i[i][0][b] && entry_strb_i[i][2][b]) ||
                      (entry_strb_i[i][1][b] && entry_strb_i[i][2][b]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // Corrected strobes are registered per entry and reduced in stage 2
  always_ff @(posedge clk_i) begin
    s2_slot_q    <= s1_slot_q;
    s2_mask_q    <= s1_mask_q;
    s2_cand_q    <= cand;
    s2_younger_q <= younger;
    s2_unc_q     <= unc;
    s2_fixed_q   <= hit & differ;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: youngest entry per byte
  // ---------------------------------------------------------------------------

  // Entries below the load's position are younger than those at or above it,
  // which are older entries that wrapped. The youngest candidate is the highest
  // one below the position, or else the highest one overall.

  logic       [LANES-1:0][DEPTH-1:0] sel;
  logic       [LANES-1:0]            held;
  vec_t                              unc_first;
  vec_t                              s3_unc_first_q;
  kun_epoch_t                        unc_epoch;
  logic                              s3_valid_q;
  slot_t                             s3_slot_q;
  logic       [LANES-1:0]            s3_mask_q;
  logic       [LANES-1:0][DEPTH-1:0] s3_sel_q;
  logic       [LANES-1:0]            s3_cover_q;
  logic                              s3_unc_q;
  kun_err_t                          addr_err_q;

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      if (|(s2_cand_q[b] & s2_younger_q)) begin
        sel[b] = highest(s2_cand_q[b] & s2_younger_q);
      end else begin
        sel[b] = highest(s2_cand_q[b]);
      end
      held[b] = |s2_cand_q[b];
    end
  end

  assign unc_first = lowest(s2_unc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slot_q      <= s2_slot_q;
    s3_mask_q      <= s2_mask_q;
    s3_sel_q       <= sel;
    s3_cover_q     <= held;
    s3_unc_q       <= |s2_unc_q;
    s3_unc_first_q <= unc_first;
  end

  // The epoch of an uncorrectable address is picked in stage 3, off the
  // select path.
  always_comb begin
    unc_epoch = '0;
    for (int i = 0; i < DEPTH; i++) begin
      unc_epoch |= s3_unc_first_q[i] ? entry_epoch_i[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_err_q <= '0;
    end else begin
      addr_err_q <= '{
          valid: s3_valid_q && s3_unc_q,
          cause: ERR_SB_ECC,
          field: FLD_NONE,
          epoch: unc_epoch,
          addr: addr_q[s3_slot_q]
      };
    end
  end

  assign addr_err_o = addr_err_q;

  // ---------------------------------------------------------------------------
  // Stage 3: byte select and decode
  // ---------------------------------------------------------------------------

  logic       [LANES-1:0][SB_LANE_CODE_W-1:0] lane_code;
  logic       [LANES-1:0][SB_LANE_DATA_W-1:0] lane_data;
  kun_epoch_t [LANES-1:0]                     lane_epoch;
  logic       [LANES-1:0]                     lane_single;
  logic       [LANES-1:0]                     lane_double;
  logic       [LANES-1:0]                     lane_bad;
  logic       [LANES-1:0]                     bad_first;
  kun_epoch_t                                 bad_epoch;
  logic                                       covered;
  kun_err_t                                   lane_err_q;

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      lane_code[b]  = '0;
      lane_epoch[b] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        lane_code[b] |= s3_sel_q[b][i] ? entry_lane_i[i][b] : '0;
        lane_epoch[b] |= s3_sel_q[b][i] ? entry_epoch_i[i] : '0;
      end
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    // The corrected code word is not kept, only its data byte.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SB_LANE_CODE_W-1:0] fixed;
    /* verilator lint_on UNUSEDSIGNAL */

    kun_sb_lane_dec u_dec (
        .code_i      (lane_code[b]),
        .data_o      (lane_data[b]),
        .code_o      (fixed),
        .single_err_o(lane_single[b]),
        .double_err_o(lane_double[b])
    );
  end

  assign lane_bad = lane_double & s3_cover_q;
  assign covered  = (s3_cover_q & s3_mask_q) == s3_mask_q;

  always_comb begin
    bad_first = lane_bad & ~(lane_bad << 1) & ~(lane_bad << 2) & ~(lane_bad << 3) &
        ~(lane_bad << 4) & ~(lane_bad << 5) & ~(lane_bad << 6) & ~(lane_bad << 7);
    bad_epoch = '0;
    for (int b = 0; b < LANES; b++) begin
      bad_epoch |= bad_first[b] ? lane_epoch[b] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_err_q <= '0;
    end else begin
      lane_err_q <= '{
          valid: s3_valid_q && (|lane_bad),
          cause: ERR_SB_ECC,
          field: FLD_NONE,
          epoch: bad_epoch,
          addr: addr_q[s3_slot_q]
      };
    end
  end

  assign lane_err_o = lane_err_q;

  assign corrected_o = (s2_valid_q && (|s2_fixed_q)) ||
                       (s3_valid_q && (|(lane_single & s3_cover_q)));

  // ---------------------------------------------------------------------------
  // Bus reads
  // ---------------------------------------------------------------------------

  logic        issue_push;
  logic        issue_valid;
  logic        issue_pop;
  slot_t       issue_slot;
  logic        out_load;
  logic        bus_valid_q;
  logic        bus_valid_d;
  kun_ld_req_t bus_req_q;
  logic        issue_drop;

  assign issue_push = s3_valid_q && !covered && !discard_q[s3_slot_q] && !flush_i;

  // Every slot holds at most one place in the queue, so it never fills.
  kun_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(NUM_SLOT)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(issue_push),
      .push_ready_o(),
      .push_data_i (s3_slot_q),
      .pop_valid_o (issue_valid),
      .pop_ready_i (issue_pop),
      .pop_data_o  (issue_slot),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  assign out_load   = !bus_valid_q || bus_ld_ready_i;
  assign issue_pop  = issue_valid && out_load;
  assign issue_drop = discard_q[issue_slot] || flush_i;

  always_comb begin
    bus_valid_d = bus_valid_q && !bus_ld_ready_i;
    if (issue_pop) begin
      bus_valid_d = !issue_drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_valid_q <= 1'b0;
    end else begin
      bus_valid_q <= bus_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_pop) begin
      bus_req_q <= '{id: issue_slot, addr: addr_q[issue_slot], size: size_q[issue_slot]};
    end
  end

  assign bus_ld_valid_o = bus_valid_q;
  assign bus_ld_req_o   = bus_req_q;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Snapshot bytes sit in their lanes and read data comes right-justified, so
  // the snapshot is shifted down by the offset before the merge.

  logic      [      2:0]                     rsp_offset;
  logic      [ XLEN-1:0]                     rsp_snap;
  logic      [LANES-1:0]                     rsp_cover;
  logic      [LANES-1:0][SB_LANE_DATA_W-1:0] rsp_merge;
  logic                                      rsp_send;
  kun_drsp_t                                 rsp_q;
  kun_drsp_t                                 rsp_d;

  assign rsp_send   = (|done) && !flush_i;
  assign rsp_offset = addr_q[rsp_slot][2:0];
  assign rsp_snap   = snap_q[rsp_slot] >> {rsp_offset, 3'b000};
  assign rsp_cover  = cover_q[rsp_slot] >> rsp_offset;

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      rsp_merge[b] = rsp_cover[b] ? rsp_snap[8*b+:8] : mem_q[rsp_slot][8*b+:8];
    end
    rsp_d = '{
        valid: rsp_send,
        id: id_q[rsp_slot],
        data: err_q[rsp_slot] ? '0 : rsp_merge & size_mask(size_q[rsp_slot]),
        err: err_q[rsp_slot]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign ld_rsp_o = rsp_q;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  slot_t rd_slot;

  assign rd_slot = bus_ld_rsp_i.id;

  always_comb begin
    state_d   = state_q;
    discard_d = discard_q;
    err_d     = err_q;

    if (accept) begin
      state_d[alloc_slot]   = SLOT_LOOKUP;
      discard_d[alloc_slot] = 1'b0;
      err_d[alloc_slot]     = 1'b0;
    end

    if (s3_valid_q) begin
      err_d[s3_slot_q] = s3_unc_q || (|lane_bad);
      if (discard_q[s3_slot_q] || flush_i) begin
        state_d[s3_slot_q] = SLOT_IDLE;
      end else if (covered) begin
        state_d[s3_slot_q] = SLOT_DONE;
      end else begin
        state_d[s3_slot_q] = SLOT_ISSUE;
      end
    end

    if (issue_pop) begin
      state_d[issue_slot] = issue_drop ? SLOT_IDLE : SLOT_READ;
    end

    if (bus_ld_rsp_i.valid) begin
      err_d[rd_slot]   = err_q[rd_slot] || bus_ld_rsp_i.err;
      state_d[rd_slot] = (discard_q[rd_slot] || flush_i) ? SLOT_IDLE : SLOT_DONE;
    end

    if (rsp_send) begin
      state_d[rsp_slot] = SLOT_IDLE;
    end

    if (flush_i) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (state_q[s] == SLOT_DONE) begin
          state_d[s] = SLOT_IDLE;
        end else if (state_q[s] != SLOT_IDLE) begin
          discard_d[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NUM_SLOT{SLOT_IDLE}};
      discard_q <= '0;
      err_q     <= '0;
    end else begin
      state_q   <= state_d;
      discard_q <= discard_d;
      err_q     <= err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      id_q[alloc_slot]   <= ld_req_i.id;
      addr_q[alloc_slot] <= ld_req_i.addr;
      size_q[alloc_slot] <= ld_req_i.size;
    end
    if (s3_valid_q) begin
      snap_q[s3_slot_q]  <= lane_data;
      cover_q[s3_slot_q] <= s3_cover_q;
    end
    if (bus_ld_rsp_i.valid) begin
      mem_q[rd_slot] <= bus_ld_rsp_i.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT_INIT(depth_power_of_two, DEPTH == 2 ** $clog2(DEPTH))

  `KUN_ASSERT(load_is_load, (ld_valid_i && ld_ready_o) |-> (ld_req_i.op == DOP_LOAD), clk_i, rst_ni)

  `KUN_ASSERT(read_rsp_expected, bus_ld_rsp_i.valid |-> (state_q[rd_slot] == SLOT_READ), clk_i,
              rst_ni)

  `KUN_ASSERT(bus_req_stable, (bus_ld_valid_o && !bus_ld_ready_i) |=> (bus_ld_valid_o && $stable
                              (bus_ld_req_o)), clk_i, rst_ni)

  `KUN_ASSERT(lookup_slot_owned, s1_valid_q |-> (state_q[s1_slot_q] == SLOT_LOOKUP), clk_i, rst_ni)

  `KUN_ASSERT(error_without_data, (ld_rsp_o.valid && ld_rsp_o.err) |-> (ld_rsp_o.data == '0), clk_i,
              rst_ni)

  `KUN_COVER(forward_full, s3_valid_q && covered, clk_i, rst_ni)

  `KUN_COVER(forward_partial, s3_valid_q && !covered && (|s3_cover_q), clk_i, rst_ni)

endmodule
