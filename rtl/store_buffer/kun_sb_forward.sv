// =============================================================================
// kun_sb_forward.sv
// Forwarding compare, youngest-byte pick and lane decode
// =============================================================================

module kun_sb_forward
  import kun_pkg::*;
  import kun_sb_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH
) (
    input  logic                                                                      clk_i,
    input  logic                                                                      rst_ni,
    // Encoded probe of a load
    input  logic                                                                      probe_valid_i,
    input  kun_sb_slot_t                                                              probe_slot_i,
    input  logic         [SB_ADDR_CODE_W-1:0]                                         probe_code_i,
    input  logic         [    AXI_STRB_W-1:0]                                         probe_mask_i,
    // Entries
    input  logic         [         DEPTH-1:0]                                         entry_valid_i,
    input  logic         [         DEPTH-1:0][SB_ADDR_CODE_W-1:0]                     entry_addr_i,
    input  logic         [         DEPTH-1:0][               2:0][    AXI_STRB_W-1:0] entry_strb_i,
    input  logic         [         DEPTH-1:0][    AXI_STRB_W-1:0][SB_LANE_CODE_W-1:0] entry_lane_i,
    input  kun_epoch_t   [         DEPTH-1:0]                                         entry_epoch_i,
    input  logic         [ $clog2(DEPTH)-1:0]                                         position_i,
    input  logic         [     MAX_LOADS-1:0][       PADDR_W-1:0]                     slot_addr_i,
    // Youngest bytes of the load, four cycles after its probe
    output logic                                                                      valid_o,
    output kun_sb_slot_t                                                              slot_o,
    output logic         [    AXI_STRB_W-1:0]                                         mask_o,
    output logic         [    AXI_STRB_W-1:0][SB_LANE_DATA_W-1:0]                     data_o,
    output logic         [    AXI_STRB_W-1:0]                                         single_o,
    output logic         [    AXI_STRB_W-1:0]                                         double_o,
    output kun_epoch_t   [    AXI_STRB_W-1:0]                                         epoch_o,
    output logic         [    AXI_STRB_W-1:0]                                         cover_o,
    output logic                                                                      unc_o,
    output logic                                                                      fixed_o,
    output kun_err_t                                                                  addr_err_o
);

  `include "kun_assert.svh"

  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned GROUP = (DEPTH < 8) ? DEPTH : 8;
  localparam int unsigned GROUPS = DEPTH / GROUP;
  localparam int unsigned PICK_W = (GROUPS > GROUP) ? GROUPS : GROUP;

  typedef logic [DEPTH-1:0] vec_t;
  typedef logic [PICK_W-1:0] pick_t;

  // Highest set bit, one-hot, through a log-depth suffix OR
  function automatic pick_t highest(input pick_t x);
    pick_t above;
    above = x;
    for (int s = 1; s < PICK_W; s = s * 2) begin
      above = above | (above >> s);
    end
    return x & ~(above >> 1);
  endfunction

  // Youngest member: the highest one below the load's position, or else the
  // highest one, which is an older entry that wrapped
  function automatic pick_t youngest(input pick_t members, input pick_t below);
    return (|(members & below)) ? highest(members & below) : highest(members);
  endfunction

  // Lowest set bit, one-hot, through a log-depth prefix OR
  function automatic pick_t lowest(input pick_t x);
    pick_t below;
    below = x;
    for (int s = 1; s < PICK_W; s = s * 2) begin
      below = below | (below << s);
    end
    return x & ~(below << 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: address compare and voted strobes
  // ---------------------------------------------------------------------------

  vec_t                                hit;
  vec_t                                unc;
  vec_t                                younger;
  vec_t                                differ;
  logic         [LANES-1:0][DEPTH-1:0] cand;
  logic                                s2_valid_q;
  kun_sb_slot_t                        s2_slot_q;
  logic         [LANES-1:0]            s2_mask_q;
  logic         [LANES-1:0][DEPTH-1:0] s2_cand_q;
  vec_t                                s2_younger_q;
  vec_t                                s2_unc_q;
  vec_t                                s2_fixed_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_match
    logic hit_raw;
    logic unc_raw;

    kun_sb_addr_match u_match (
        .stored_i       (entry_addr_i[i]),
        .probe_i        (probe_code_i),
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
        cand[b][i] = hit[i] && probe_mask_i[b] &&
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
      s2_valid_q <= probe_valid_i;
    end
  end

  // Corrected strobes are registered per entry and reduced in stage 2
  always_ff @(posedge clk_i) begin
    s2_slot_q    <= probe_slot_i;
    s2_mask_q    <= probe_mask_i;
    s2_cand_q    <= cand;
    s2_younger_q <= younger;
    s2_unc_q     <= unc;
    s2_fixed_q   <= hit & differ;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: youngest entry per byte within each group of eight
  // ---------------------------------------------------------------------------

  // Entries below the load's position are younger than those at or above it,
  // which are older entries that wrapped. Every group picks its youngest
  // candidate per byte and reads that entry's lane code and epoch. Stage 3
  // then picks among the groups by the same rule, because a group with a
  // candidate below the position is younger than every group without one.

  logic         [ LANES-1:0][GROUPS-1:0]                     group_any;
  logic         [ LANES-1:0][GROUPS-1:0]                     group_young;
  logic         [ LANES-1:0][GROUPS-1:0][SB_LANE_CODE_W-1:0] group_code;
  kun_epoch_t   [ LANES-1:0][GROUPS-1:0]                     group_epoch;
  logic         [GROUPS-1:0]                                 unc_any;
  vec_t                                                      unc_member;
  logic         [GROUPS-1:0]                                 s3_unc_any_q;
  vec_t                                                      s3_unc_member_q;
  logic         [GROUPS-1:0]                                 unc_group;
  kun_epoch_t                                                unc_epoch;
  logic                                                      s3_valid_q;
  kun_sb_slot_t                                              s3_slot_q;
  logic         [ LANES-1:0]                                 s3_mask_q;
  logic         [ LANES-1:0][GROUPS-1:0]                     s3_any_q;
  logic         [ LANES-1:0][GROUPS-1:0]                     s3_young_q;
  logic         [ LANES-1:0][GROUPS-1:0][SB_LANE_CODE_W-1:0] s3_code_q;
  kun_epoch_t   [ LANES-1:0][GROUPS-1:0]                     s3_epoch_q;
  logic                                                      s3_unc;
  logic                                                      fixed_strobe;

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      for (int g = 0; g < GROUPS; g++) begin
        pick_t members;
        pick_t below;
        pick_t pick;
        members           = pick_t'(s2_cand_q[b][g*GROUP+:GROUP]);
        below             = pick_t'(s2_younger_q[g*GROUP+:GROUP]);
        pick              = youngest(members, below);
        group_any[b][g]   = |members;
        group_young[b][g] = |(members & below);
        group_code[b][g]  = '0;
        group_epoch[b][g] = '0;
        for (int k = 0; k < GROUP; k++) begin
          group_code[b][g] |= pick[k] ? entry_lane_i[g*GROUP+k][b] : '0;
          group_epoch[b][g] |= pick[k] ? entry_epoch_i[g*GROUP+k] : '0;
        end
      end
    end
  end

  // The first entry with an uncorrectable address is picked in two levels.
  // This stage keeps the lowest entry of every group and a flag per group,
  // and stage 3 picks the lowest flagged group. A single 64-entry pick was
  // mapped as a ripple too long for one cycle.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pick_t members;
      pick_t pick;
      members                    = pick_t'(s2_unc_q[g*GROUP+:GROUP]);
      pick                       = lowest(members);
      unc_any[g]                 = |members;
      unc_member[g*GROUP+:GROUP] = pick[GROUP-1:0];
    end
  end

  assign fixed_strobe = s2_valid_q && (|s2_fixed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slot_q       <= s2_slot_q;
    s3_mask_q       <= s2_mask_q;
    s3_any_q        <= group_any;
    s3_young_q      <= group_young;
    s3_code_q       <= group_code;
    s3_epoch_q      <= group_epoch;
    s3_unc_any_q    <= unc_any;
    s3_unc_member_q <= unc_member;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: youngest group per byte and decode
  // ---------------------------------------------------------------------------

  // Every group's code is decoded while the youngest group is picked, so the
  // decode and the pick run side by side.

  logic         [LANES-1:0][        GROUPS-1:0][SB_LANE_DATA_W-1:0] group_data;
  logic         [LANES-1:0][        GROUPS-1:0]                     group_single;
  logic         [LANES-1:0][        GROUPS-1:0]                     group_double;
  logic         [LANES-1:0][SB_LANE_DATA_W-1:0]                     pick_data;
  logic         [LANES-1:0]                                         pick_single;
  logic         [LANES-1:0]                                         pick_double;
  kun_epoch_t   [LANES-1:0]                                         pick_epoch;
  logic         [LANES-1:0]                                         held;
  logic                                                             s4_valid_q;
  kun_sb_slot_t                                                     s4_slot_q;
  logic         [LANES-1:0]                                         s4_mask_q;
  logic         [LANES-1:0][SB_LANE_DATA_W-1:0]                     s4_data_q;
  logic         [LANES-1:0]                                         s4_single_q;
  logic         [LANES-1:0]                                         s4_double_q;
  kun_epoch_t   [LANES-1:0]                                         s4_epoch_q;
  logic         [LANES-1:0]                                         s4_cover_q;
  logic                                                             s4_unc_q;
  kun_err_t                                                         addr_err_q;

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      // The corrected code word is not kept, only its data byte.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SB_LANE_CODE_W-1:0] fixed;
      /* verilator lint_on UNUSEDSIGNAL */

      kun_sb_lane_dec u_dec (
          .code_i      (s3_code_q[b][g]),
          .data_o      (group_data[b][g]),
          .code_o      (fixed),
          .single_err_o(group_single[b][g]),
          .double_err_o(group_double[b][g])
      );
    end
  end

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      pick_t pick;
      pick           = youngest(pick_t'(s3_any_q[b]), pick_t'(s3_young_q[b]));
      held[b]        = |s3_any_q[b];
      pick_data[b]   = '0;
      pick_single[b] = 1'b0;
      pick_double[b] = 1'b0;
      pick_epoch[b]  = '0;
      for (int g = 0; g < GROUPS; g++) begin
        pick_data[b] |= pick[g] ? group_data[b][g] : '0;
        pick_single[b] |= pick[g] && group_single[b][g];
        pick_double[b] |= pick[g] && group_double[b][g];
        pick_epoch[b] |= pick[g] ? s3_epoch_q[b][g] : '0;
      end
    end
  end

  // The epoch of an uncorrectable address is picked here, off the select path
  assign s3_unc    = |s3_unc_any_q;
  assign unc_group = GROUPS'(lowest(pick_t'(s3_unc_any_q)));

  always_comb begin
    unc_epoch = '0;
    for (int g = 0; g < GROUPS; g++) begin
      kun_epoch_t member_epoch;
      member_epoch = '0;
      for (int k = 0; k < GROUP; k++) begin
        member_epoch |= s3_unc_member_q[g*GROUP+k] ? entry_epoch_i[g*GROUP+k] : '0;
      end
      unc_epoch |= unc_group[g] ? member_epoch : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      addr_err_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      addr_err_q <= '{
          valid: s3_valid_q && s3_unc,
          cause: ERR_SB_ECC,
          field: FLD_NONE,
          epoch: unc_epoch,
          addr: slot_addr_i[s3_slot_q]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    s4_slot_q   <= s3_slot_q;
    s4_mask_q   <= s3_mask_q;
    s4_data_q   <= pick_data;
    s4_single_q <= pick_single;
    s4_double_q <= pick_double;
    s4_epoch_q  <= pick_epoch;
    s4_cover_q  <= held;
    s4_unc_q    <= s3_unc;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign valid_o    = s4_valid_q;
  assign slot_o     = s4_slot_q;
  assign mask_o     = s4_mask_q;
  assign data_o     = s4_data_q;
  assign single_o   = s4_single_q;
  assign double_o   = s4_double_q;
  assign epoch_o    = s4_epoch_q;
  assign cover_o    = s4_cover_q;
  assign unc_o      = s4_unc_q;
  assign fixed_o    = fixed_strobe;
  assign addr_err_o = addr_err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(held_only_in_mask, s3_valid_q |-> ((held & ~s3_mask_q) == '0), clk_i, rst_ni)

endmodule
