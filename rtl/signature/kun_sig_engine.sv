// =============================================================================
// kun_sig_engine.sv
// Two-stage CRC-64 fold of one core's records
// =============================================================================

module kun_sig_engine
  import kun_pkg::*;
  import kun_signature_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           count_load_i,
    input  kun_target_t                    target_i,
    input  kun_rec_lanes_t                 rec_i,
    input  kun_boundary_t                  boundary_i,
    output logic           [RET_CNT_W-1:0] count_o,
    output kun_epoch_t                     open_epoch_o,
    output logic                           close_valid_o,
    output kun_epoch_t                     close_epoch_o,
    output logic           [    CRC_W-1:0] close_crc_o
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Record image and fold matrices
  // ---------------------------------------------------------------------------

  localparam logic [CRC_W-1:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  localparam int unsigned IMG_W = $bits(kun_signature_image_t);
  localparam int unsigned ONE_W = CRC_W + IMG_W;
  localparam int unsigned TWO_W = CRC_W + 2 * IMG_W;
  localparam int unsigned BND_DEPTH = NUM_SLOTS;

  // Each result bit of a bit-serial CRC over [state, data] is an XOR of some
  // input bits. The masks are found once at elaboration by running the
  // serial CRC on masks instead of bits.
  typedef logic [CRC_W-1:0][ONE_W-1:0] one_mat_t;
  typedef logic [CRC_W-1:0][TWO_W-1:0] two_mat_t;

  function automatic one_mat_t fold_one_matrix();
    one_mat_t state;
    logic [ONE_W-1:0] feedback;
    for (int bit_idx = 0; bit_idx < CRC_W; bit_idx++) begin
      state[bit_idx] = '0;
      state[bit_idx][IMG_W+bit_idx] = 1'b1;
    end
    for (int data_idx = IMG_W - 1; data_idx >= 0; data_idx--) begin
      feedback = state[CRC_W-1];
      feedback[data_idx] ^= 1'b1;
      for (int bit_idx = CRC_W - 1; bit_idx > 0; bit_idx--) begin
        state[bit_idx] = state[bit_idx-1] ^ (CRC_POLY[bit_idx] ? feedback : '0);
      end
      state[0] = CRC_POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  function automatic two_mat_t fold_two_matrix();
    two_mat_t state;
    logic [TWO_W-1:0] feedback;
    for (int bit_idx = 0; bit_idx < CRC_W; bit_idx++) begin
      state[bit_idx] = '0;
      state[bit_idx][2*IMG_W+bit_idx] = 1'b1;
    end
    for (int data_idx = 2 * IMG_W - 1; data_idx >= 0; data_idx--) begin
      feedback = state[CRC_W-1];
      feedback[data_idx] ^= 1'b1;
      for (int bit_idx = CRC_W - 1; bit_idx > 0; bit_idx--) begin
        state[bit_idx] = state[bit_idx-1] ^ (CRC_POLY[bit_idx] ? feedback : '0);
      end
      state[0] = CRC_POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam one_mat_t FOLD_ONE = fold_one_matrix();
  localparam two_mat_t FOLD_TWO = fold_two_matrix();

  function automatic logic [CRC_W-1:0] apply_state_one(input logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    for (int bit_idx = 0; bit_idx < CRC_W; bit_idx++) begin
      result[bit_idx] = ^(FOLD_ONE[bit_idx][ONE_W-1:IMG_W] & state);
    end
    return result;
  endfunction

  function automatic logic [CRC_W-1:0] apply_state_two(input logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    for (int bit_idx = 0; bit_idx < CRC_W; bit_idx++) begin
      result[bit_idx] = ^(FOLD_TWO[bit_idx][TWO_W-1:2*IMG_W] & state);
    end
    return result;
  endfunction

  localparam logic [CRC_W-1:0] INIT_ONE = apply_state_one(CRC_INIT);

  // ---------------------------------------------------------------------------
  // Delay line: boundaries for a record are known before it is folded
  // ---------------------------------------------------------------------------

  localparam int unsigned DELAY = POLICY_LAT + 1;

  kun_rec_lanes_t [DELAY:0] delay_q;

  assign delay_q[0] = rec_i;

  for (genvar stage = 0; stage < DELAY; stage++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay_q[stage+1] <= '0;
      end else if (flush_i || count_load_i) begin
        delay_q[stage+1] <= '0;
      end else begin
        delay_q[stage+1] <= delay_q[stage];
      end
    end
  end

  kun_rec_lanes_t lanes;

  assign lanes = delay_q[DELAY];

  // ---------------------------------------------------------------------------
  // Boundary queue
  // ---------------------------------------------------------------------------

  logic                     bnd_valid;
  logic                     bnd_pop;
  kun_signature_bnd_entry_t bnd_head;
  logic                     bnd_push_ready;

  kun_fifo #(
      .WIDTH($bits(kun_signature_bnd_entry_t)),
      .DEPTH(BND_DEPTH)
  ) u_boundaries (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i || count_load_i),
      .push_valid_i(boundary_i.valid),
      .push_ready_o(bnd_push_ready),
      .push_data_i ({boundary_i.epoch, boundary_i.count}),
      .pop_valid_o (bnd_valid),
      .pop_ready_i (bnd_pop),
      .pop_data_o  (bnd_head),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  // ---------------------------------------------------------------------------
  // Stage A: close position, count and data contributions
  // ---------------------------------------------------------------------------

  // A + B == K without a carry chain: every sum bit must equal the carry
  // that the bit below would produce if the sum were K.
  function automatic logic sum_equals(input logic [RET_CNT_W-1:0] a, input logic [RET_CNT_W-1:0] b,
                                      input logic [RET_CNT_W-1:0] k);
    logic [RET_CNT_W-1:0] carry_in;
    carry_in = {
      (a[RET_CNT_W-2:0] & b[RET_CNT_W-2:0]) |
                ((a[RET_CNT_W-2:0] ^ b[RET_CNT_W-2:0]) & ~k[RET_CNT_W-2:0]),
      1'b0
    };
    return (a ^ b ^ k) == carry_in;
  endfunction

  localparam int unsigned COUNT_HALF = RET_CNT_W / 2;

  logic                 [RET_CNT_W-1:0] count_q;
  logic                 [RET_CNT_W-1:0] count_plus1;
  logic                 [RET_CNT_W-1:0] count_plus2;
  logic                 [RET_CNT_W-1:0] count_after1;
  logic                 [          1:0] count_step;
  logic                                 count_carry;
  logic                                 count_low_ones_q;
  kun_epoch_t                           open_epoch_q;
  kun_signature_close_e                 close_pos;
  logic                                 last0;
  logic                                 last1;
  logic                                 at_count;
  logic                                 at_count_plus1;
  logic                                 at_count_plus2;

  assign last0 = lanes[0].valid && lanes[0].last;
  assign last1 = lanes[1].valid && lanes[1].last;
  assign count_plus1 = count_q + RET_CNT_W'(1);
  assign count_plus2 = count_q + RET_CNT_W'(2);

  // The high half takes its carry from a registered flag of bits [31:1] of
  // the low half all set, so no carry chain spans the whole count. Mapped as
  // one 64-bit adder, the chain came out as a ripple that missed setup.
  assign count_step = 2'(last0) + 2'(last1);
  assign count_carry = count_low_ones_q && (count_step[1] || (count_step[0] && count_q[0]));
  assign count_after1 = {
    count_q[RET_CNT_W-1:COUNT_HALF] + COUNT_HALF'(count_carry),
    count_q[COUNT_HALF-1:0] + COUNT_HALF'(count_step)
  };

  // The close position compares the boundary with the count and the two
  // counts after it straight from count_q, so no adder lies on the path into
  // the boundary queue's pointers.
  assign at_count = count_q == bnd_head.count;
  assign at_count_plus1 = sum_equals(count_q, RET_CNT_W'(1), bnd_head.count);
  assign at_count_plus2 = sum_equals(count_q, RET_CNT_W'(2), bnd_head.count);

  // One epoch closes per cycle at most. The policy never places two
  // boundaries inside one retirement cycle, and both engines apply the same
  // rule, so a faulty stream that does cannot hide a difference.
  always_comb begin
    close_pos = CLOSE_NONE;
    if (bnd_valid) begin
      if (at_count) begin
        close_pos = CLOSE_BEFORE;
      end else if (last0 && at_count_plus1) begin
        close_pos = CLOSE_AFTER0;
      end else if (last1 && (last0 ? at_count_plus2 : at_count_plus1)) begin
        close_pos = CLOSE_AFTER1;
      end
    end
  end

  assign bnd_pop = (close_pos != CLOSE_NONE);

  kun_signature_image_t             image0;
  kun_signature_image_t             image1;
  logic                 [CRC_W-1:0] contrib0_alone;
  logic                 [CRC_W-1:0] contrib0_first;
  logic                 [CRC_W-1:0] contrib1;

  always_comb begin
    image0 = '{
        last: lanes[0].last,
        store: lanes[0].store,
        pc: lanes[0].pc,
        next_pc: lanes[0].next_pc,
        insn: lanes[0].insn,
        dest: lanes[0].dest,
        dest_idx: lanes[0].dest_idx,
        wdata: lanes[0].wdata,
        trap: lanes[0].trap,
        cause: lanes[0].cause
    };
    image1 = '{
        last: lanes[1].last,
        store: lanes[1].store,
        pc: lanes[1].pc,
        next_pc: lanes[1].next_pc,
        insn: lanes[1].insn,
        dest: lanes[1].dest,
        dest_idx: lanes[1].dest_idx,
        wdata: lanes[1].wdata,
        trap: lanes[1].trap,
        cause: lanes[1].cause
    };
    for (int bit_idx = 0; bit_idx < CRC_W; bit_idx++) begin
      contrib0_alone[bit_idx] = ^(FOLD_ONE[bit_idx][IMG_W-1:0] & image0);
      contrib0_first[bit_idx] = ^(FOLD_TWO[bit_idx][2*IMG_W-1:IMG_W] & image0);
      contrib1[bit_idx]       = ^(FOLD_ONE[bit_idx][IMG_W-1:0] & image1);
    end
  end

  logic                 [CRC_W-1:0] contrib0_alone_q;
  logic                 [CRC_W-1:0] contrib0_first_q;
  logic                 [CRC_W-1:0] contrib1_q;
  logic                             valid0_q;
  logic                             valid1_q;
  kun_signature_close_e             close_pos_q;
  kun_epoch_t                       fold_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q          <= '0;
      count_low_ones_q <= 1'b0;
      open_epoch_q     <= '0;
      valid0_q         <= 1'b0;
      valid1_q         <= 1'b0;
      close_pos_q      <= CLOSE_NONE;
      fold_epoch_q     <= '0;
    end else if (count_load_i) begin
      count_q          <= target_i.count;
      count_low_ones_q <= &target_i.count[COUNT_HALF-1:1];
      open_epoch_q     <= target_i.epoch;
      valid0_q         <= 1'b0;
      valid1_q         <= 1'b0;
      close_pos_q      <= CLOSE_NONE;
    end else if (flush_i) begin
      valid0_q    <= 1'b0;
      valid1_q    <= 1'b0;
      close_pos_q <= CLOSE_NONE;
    end else begin
      count_q          <= count_after1;
      count_low_ones_q <= &count_after1[COUNT_HALF-1:1];
      valid0_q         <= lanes[0].valid;
      valid1_q         <= lanes[1].valid;
      close_pos_q      <= close_pos;
      fold_epoch_q     <= open_epoch_q;
      if (bnd_pop) begin
        open_epoch_q <= bnd_head.epoch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    contrib0_alone_q <= contrib0_alone;
    contrib0_first_q <= contrib0_first;
    contrib1_q       <= contrib1;
  end

  // ---------------------------------------------------------------------------
  // Stage B: state update and epoch close
  // ---------------------------------------------------------------------------

  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] state_d;
  logic [CRC_W-1:0] base;
  logic [CRC_W-1:0] after0;
  logic [CRC_W-1:0] after1;
  logic [CRC_W-1:0] base_one;
  logic [CRC_W-1:0] base_two;
  logic             close_valid_d;
  logic [CRC_W-1:0] close_crc_d;

  assign base     = (close_pos_q == CLOSE_BEFORE) ? CRC_INIT : state_q;
  assign base_one = apply_state_one(base);
  assign base_two = apply_state_two(base);

  // Lane 0 alone, lane 1 alone on a fresh epoch, or both lanes in one epoch
  assign after0   = valid0_q ? (base_one ^ contrib0_alone_q) : base;
  assign after1   = valid0_q ? (base_two ^ contrib0_first_q ^ contrib1_q) : (base_one ^ contrib1_q);

  always_comb begin
    state_d       = state_q;
    close_valid_d = 1'b0;
    close_crc_d   = state_q;
    unique case (close_pos_q)
      CLOSE_BEFORE: begin
        close_valid_d = 1'b1;
        close_crc_d   = state_q;
        state_d       = valid1_q ? after1 : after0;
      end
      CLOSE_AFTER0: begin
        close_valid_d = 1'b1;
        close_crc_d   = after0;
        state_d       = valid1_q ? (INIT_ONE ^ contrib1_q) : CRC_INIT;
      end
      CLOSE_AFTER1: begin
        close_valid_d = 1'b1;
        close_crc_d   = after1;
        state_d       = CRC_INIT;
      end
      default: begin
        state_d = valid1_q ? after1 : after0;
      end
    endcase
  end

  logic                   close_valid_q;
  kun_epoch_t             close_epoch_q;
  logic       [CRC_W-1:0] close_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CRC_INIT;
      close_valid_q <= 1'b0;
      close_epoch_q <= '0;
      close_crc_q   <= '0;
    end else if (count_load_i || flush_i) begin
      state_q       <= CRC_INIT;
      close_valid_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      close_valid_q <= close_valid_d;
      close_epoch_q <= fold_epoch_q;
      close_crc_q   <= close_crc_d;
    end
  end

  assign count_o       = count_q;
  assign open_epoch_o  = open_epoch_q;
  assign close_valid_o = close_valid_q;
  assign close_epoch_o = close_epoch_q;
  assign close_crc_o   = close_crc_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(boundary_queue_never_full, boundary_i.valid |-> bnd_push_ready, clk_i, rst_ni)
  `KUN_ASSERT(lane1_follows_lane0, lanes[1].valid |-> lanes[0].valid, clk_i, rst_ni)
  `KUN_ASSERT(count_low_ones_exact, count_low_ones_q == (&count_q[COUNT_HALF-1:1]), clk_i, rst_ni)
  `KUN_ASSERT(count_step_whole, count_after1 == count_q + RET_CNT_W'(count_step), clk_i, rst_ni)
  `KUN_ASSERT(
      close_compare_exact,
      (at_count_plus1 == (count_plus1 == bnd_head.count)) && (at_count_plus2 == (count_plus2 == bnd_head.count)),
      clk_i, rst_ni)

endmodule
