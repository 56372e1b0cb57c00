// =============================================================================
// kun_bus_atomic.sv
// Atomic and checked-access engine for one set
// =============================================================================

module kun_bus_atomic
  import kun_pkg::*;
  import kun_bus_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           resv_clear_i,
    input  logic                                           stop_i,
    input  logic         [NUM_DEV_RANGES-1:0]              dev_enable_i,
    input  logic         [NUM_DEV_RANGES-1:0][PADDR_W-1:0] dev_base_i,
    input  logic         [NUM_DEV_RANGES-1:0][PADDR_W-1:0] dev_limit_i,
    input  logic                                           req_valid_i,
    output logic                                           req_ready_o,
    input  kun_chk_req_t                                   req_i,
    input  logic         [     DATA_ID_W-1:0]              req_id_i,
    output kun_chk_rsp_t                                   rsp_o,
    output logic         [     DATA_ID_W-1:0]              rsp_id_o,
    input  logic                                           rsp_ready_i,
    output logic                                           drop_o,
    output logic                                           busy_o,
    output logic                                           write_busy_o,
    output logic                                           ar_valid_o,
    input  logic                                           ar_ready_i,
    output logic         [       PADDR_W-1:0]              ar_addr_o,
    output kun_size_e                                      ar_size_o,
    output logic                                           ar_lock_o,
    output logic                                           ar_device_o,
    output logic                                           ar_first_o,
    input  logic                                           r_valid_i,
    input  logic         [    AXI_DATA_W-1:0]              r_data_i,
    input  logic         [               1:0]              r_resp_i,
    output logic                                           aw_valid_o,
    input  logic                                           aw_ready_i,
    output logic         [       PADDR_W-1:0]              aw_addr_o,
    output kun_size_e                                      aw_size_o,
    output logic                                           aw_lock_o,
    output logic                                           aw_device_o,
    output logic                                           aw_first_o,
    output logic                                           w_valid_o,
    input  logic                                           w_ready_i,
    output logic         [    AXI_DATA_W-1:0]              w_data_o,
    output logic         [    AXI_STRB_W-1:0]              w_strb_o,
    input  logic                                           b_valid_i,
    input  logic         [               1:0]              b_resp_i,
    input  logic                                           snoop_valid_i,
    // Stores are matched by 8-byte word, so the byte offset is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [       PADDR_W-1:0]              snoop_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [               2:0]              snoop_beats_m1_i
);

  `include "kun_assert.svh"

  localparam int unsigned HALF_W = XLEN / 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  logic                                   live_q;
  kun_bus_atomic_state_e                  state_q;
  kun_bus_atomic_state_e                  state_d;

  // Request
  kun_chk_req_t                           req_q;
  logic                  [ DATA_ID_W-1:0] id_q;
  logic                                   device_q;
  logic                                   device_hit;
  logic                                   word;

  // Read of the current access gone to the AR slice, and a dropped access.
  // An SC never reads, so the flag stays clear for it.
  logic                                   read_sent_q;
  logic                                   drop;
  logic                                   drop_q;

  // Exclusive status of the current write
  logic                                   excl_q;
  logic                                   excl_d;

  // Operands and results
  logic                  [      XLEN-1:0] old_q;
  logic                  [      XLEN-1:0] old_d;
  logic                  [      XLEN-1:0] read_value;
  logic                  [      XLEN-1:0] sum_q;
  logic                                   low_carry_q;
  logic                                   low_less_q;
  logic                                   less_q;
  logic                                   less;
  logic                                   hi_less;
  logic                                   signed_op;
  logic                  [    HALF_W-1:0] old_lo;
  logic                  [    HALF_W-1:0] old_hi;
  logic                  [    HALF_W-1:0] data_lo;
  logic                  [    HALF_W-1:0] data_hi;
  logic                  [      XLEN-1:0] new_value;
  logic                  [AXI_DATA_W-1:0] wdata_q;
  logic                  [AXI_DATA_W-1:0] wdata_d;
  logic                  [      XLEN-1:0] result_q;
  logic                  [      XLEN-1:0] result_d;
  logic                                   err_q;
  logic                                   err_d;
  logic                                   wrote_q;
  logic                                   wrote_d;

  // Local reservation
  logic                                   resv_valid_q;
  logic                                   resv_valid_d;
  logic                  [   PADDR_W-1:0] resv_addr_q;
  kun_size_e                              resv_size_q;
  logic                                   resv_monitor_q;
  logic                                   resv_set;
  logic                                   amo_retry;
  logic                                   resv_hit;
  logic                                   snoop_hit;
  logic                  [           3:0] snoop_first;
  logic                  [           3:0] snoop_last;
  logic                  [           3:0] resv_word;

  // ---------------------------------------------------------------------------
  // Request and device lookup
  // ---------------------------------------------------------------------------

  // No request is taken before the first cycle after reset
  assign req_ready_o = live_q && (state_q == AT_IDLE);
  assign busy_o = (state_q != AT_IDLE);
  assign write_busy_o = (state_q == AT_WRITE) || (state_q == AT_WDATA) || (state_q == AT_BWAIT);
  assign word = (req_q.size != SIZE_D);

  kun_bus_dev_match u_dev_match (
      .enable_i(dev_enable_i),
      .base_i  (dev_base_i),
      .limit_i (dev_limit_i),
      .addr_i  (req_q.addr),
      .hit_o   (device_hit)
  );

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      req_q <= req_i;
      id_q  <= req_id_i;
    end
    if (state_q == AT_DECODE) begin
      device_q <= device_hit || (req_q.op == CHK_DEV_LOAD);
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation
  // ---------------------------------------------------------------------------

  assign resv_hit = resv_valid_q && (resv_addr_q == req_q.addr) && (resv_size_q == req_q.size);

  // Write bursts stay inside one 64-byte block, so a store hits the
  // reservation when the block matches and the word lies in the burst.
  assign resv_word = {1'b0, resv_addr_q[5:3]};
  assign snoop_first = {1'b0, snoop_addr_i[5:3]};
  assign snoop_last = snoop_first + {1'b0, snoop_beats_m1_i};
  assign snoop_hit = snoop_valid_i && (snoop_addr_i[PADDR_W-1:6] == resv_addr_q[PADDR_W-1:6]) &&
      (resv_word >= snoop_first) && (resv_word <= snoop_last);

  assign resv_set = (state_q == AT_RWAIT) && r_valid_i && (req_q.op == CHK_LR) && !r_resp_i[1];

  always_comb begin
    resv_valid_d = resv_valid_q;
    if (snoop_hit) begin
      resv_valid_d = 1'b0;
    end
    if ((state_q == AT_DECODE) && (req_q.op == CHK_SC)) begin
      resv_valid_d = 1'b0;
    end
    if (resv_set) begin
      resv_valid_d = 1'b1;
    end
    // A clear in the cycle an LR returns wins, because a failed SC is always
    // allowed and a stale reservation is not.
    if (resv_clear_i) begin
      resv_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
    end else begin
      resv_valid_q <= resv_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resv_set) begin
      resv_addr_q    <= req_q.addr;
      resv_size_q    <= req_q.size;
      resv_monitor_q <= (r_resp_i == RESP_EXOKAY);
    end
  end

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------

  kun_bus_lane_extract u_extract (
      .data_i  (r_data_i),
      .offset_i(req_q.addr[2:0]),
      .size_i  (req_q.size),
      .data_o  (read_value)
  );

  // The add and the compare are split into 32-bit halves over two cycles,
  // because a 64-bit carry chain does not fit in one cycle. Word operations
  // use the low half only, signed for MIN and MAX.
  assign signed_op = (req_q.amo == AMO_MIN) || (req_q.amo == AMO_MAX);
  assign old_lo = old_q[HALF_W-1:0];
  assign old_hi = old_q[XLEN-1:HALF_W];
  assign data_lo = req_q.data[HALF_W-1:0];
  assign data_hi = req_q.data[XLEN-1:HALF_W];

  assign hi_less = signed_op ? ($signed(old_hi) < $signed(data_hi)) : (old_hi < data_hi);

  always_comb begin
    if (word) begin
      less = (signed_op && (old_lo[HALF_W-1] != data_lo[HALF_W-1])) ? old_lo[HALF_W-1] : low_less_q;
    end else begin
      less = hi_less || ((old_hi == data_hi) && low_less_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == AT_ALU) begin
      {low_carry_q, sum_q[HALF_W-1:0]} <= {1'b0, old_lo} + {1'b0, data_lo};
      low_less_q <= old_lo < data_lo;
    end
    if (state_q == AT_ALU_HIGH) begin
      sum_q[XLEN-1:HALF_W] <= old_hi + data_hi + HALF_W'(low_carry_q);
      less_q <= less;
    end
  end

  always_comb begin
    unique case (req_q.amo)
      AMO_SWAP: new_value = req_q.data;
      AMO_ADD: new_value = sum_q;
      AMO_XOR: new_value = old_q ^ req_q.data;
      AMO_AND: new_value = old_q & req_q.data;
      AMO_OR: new_value = old_q | req_q.data;
      AMO_MIN, AMO_MINU: new_value = less_q ? old_q : req_q.data;
      AMO_MAX, AMO_MAXU: new_value = less_q ? req_q.data : old_q;
      default: new_value = req_q.data;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read stop
  // ---------------------------------------------------------------------------

  // A stop drops an access that has sent nothing to AXI: a device load,
  // AMO or LR whose first read has not gone to the AR slice, or an SC whose
  // address has not gone to the AW slice. The read and write units withhold
  // that read or address in the same cycle. An access once sent runs to its
  // end with its write and any repeated read.
  assign drop = stop_i && !read_sent_q &&
      ((state_q == AT_DECODE) || (state_q == AT_READ) || (state_q == AT_WRITE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sent_q <= 1'b0;
      drop_q      <= 1'b0;
    end else begin
      drop_q <= drop;
      if (req_valid_i && req_ready_o) begin
        read_sent_q <= 1'b0;
      end else if (ar_valid_o && ar_ready_i) begin
        read_sent_q <= 1'b1;
      end
    end
  end

  assign drop_o = drop_q;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // A word write carries its value in both halves of the bus, so the strobe
  // alone picks the lanes and no shifter is needed.
  always_comb begin
    state_d  = state_q;
    excl_d   = excl_q;
    old_d    = old_q;
    wdata_d  = wdata_q;
    result_d = result_q;
    err_d    = err_q;
    wrote_d  = wrote_q;

    unique case (state_q)
      AT_IDLE: begin
        if (req_valid_i && req_ready_o) begin
          err_d   = 1'b0;
          wrote_d = 1'b0;
          state_d = AT_DECODE;
        end
      end

      AT_DECODE: begin
        if (req_q.op == CHK_SC) begin
          excl_d  = resv_monitor_q;
          wdata_d = word ? {2{req_q.data[31:0]}} : req_q.data;
          if (resv_hit) begin
            state_d = AT_WRITE;
          end else begin
            result_d = XLEN'(1);
            state_d  = AT_DONE;
          end
        end else begin
          state_d = AT_READ;
        end
      end

      AT_READ: begin
        if (ar_ready_i) begin
          state_d = AT_RWAIT;
        end
      end

      AT_RWAIT: begin
        if (r_valid_i) begin
          old_d    = read_value;
          result_d = read_value;
          excl_d   = (r_resp_i == RESP_EXOKAY);
          if (r_resp_i[1]) begin
            err_d    = 1'b1;
            result_d = '0;
            state_d  = AT_DONE;
          end else if (req_q.op == CHK_AMO) begin
            state_d = AT_ALU;
          end else begin
            state_d = AT_DONE;
          end
        end
      end

      AT_ALU: begin
        state_d = AT_ALU_HIGH;
      end

      AT_ALU_HIGH: begin
        state_d = AT_SELECT;
      end

      AT_SELECT: begin
        wdata_d = word ? {2{new_value[31:0]}} : new_value;
        state_d = AT_WRITE;
      end

      AT_WRITE: begin
        if (aw_ready_i) begin
          state_d = AT_WDATA;
        end
      end

      AT_WDATA: begin
        if (w_ready_i) begin
          state_d = AT_BWAIT;
        end
      end

      AT_BWAIT: begin
        if (b_valid_i) begin
          if (b_resp_i[1]) begin
            err_d    = 1'b1;
            result_d = '0;
            state_d  = AT_DONE;
          end else if (excl_q && (b_resp_i == RESP_OKAY)) begin
            // Exclusive write refused: an AMO starts again from the read,
            // an SC fails.
            if (req_q.op == CHK_AMO) begin
              state_d = AT_READ;
            end else begin
              result_d = XLEN'(1);
              state_d  = AT_DONE;
            end
          end else begin
            wrote_d = 1'b1;
            if (req_q.op == CHK_SC) begin
              result_d = '0;
            end
            state_d = AT_DONE;
          end
        end
      end

      AT_DONE: begin
        if (rsp_ready_i) begin
          state_d = AT_IDLE;
        end
      end

      default: begin
        state_d = AT_IDLE;
      end
    endcase

    if (drop) begin
      state_d = AT_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      state_q <= AT_IDLE;
    end else begin
      live_q  <= 1'b1;
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    excl_q   <= excl_d;
    old_q    <= old_d;
    wdata_q  <= wdata_d;
    result_q <= result_d;
    err_q    <= err_d;
    wrote_q  <= wrote_d;
  end

  // ---------------------------------------------------------------------------
  // Bus requests and response
  // ---------------------------------------------------------------------------

  // Checked device loads are plain reads, every other read is exclusive
  assign ar_valid_o  = (state_q == AT_READ);
  assign ar_addr_o   = req_q.addr;
  assign ar_size_o   = req_q.size;
  assign ar_lock_o   = (req_q.op != CHK_DEV_LOAD);
  assign ar_device_o = device_q;
  assign ar_first_o  = !read_sent_q;

  assign aw_valid_o  = (state_q == AT_WRITE);
  assign aw_addr_o   = req_q.addr;
  assign aw_size_o   = req_q.size;
  assign aw_lock_o   = excl_q;
  assign aw_device_o = device_q;
  assign aw_first_o  = !read_sent_q;

  assign w_valid_o   = (state_q == AT_WDATA);
  assign w_data_o    = wdata_q;
  assign w_strb_o    = size_strb(req_q.addr[2:0], req_q.size);

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = (state_q == AT_DONE);
    rsp_o.data  = result_q;
    rsp_o.err   = err_q;
    rsp_o.wrote = wrote_q;
  end

  assign rsp_id_o = id_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSERT(no_read_data_unasked, r_valid_i |-> (state_q == AT_RWAIT), clk_i, rst_ni)

  `KUN_ASSERT(no_write_response_unasked, b_valid_i |-> (state_q == AT_BWAIT), clk_i, rst_ni)

  `KUN_ASSERT(sc_never_reads, (busy_o && (req_q.op == CHK_SC)) |-> (state_q != AT_READ), clk_i,
              rst_ni)

  `KUN_ASSERT(dev_load_never_writes, (busy_o && (req_q.op == CHK_DEV_LOAD)) |-> !write_busy_o,
              clk_i, rst_ni)

  assign amo_retry = (state_q == AT_BWAIT) && b_valid_i && excl_q && (b_resp_i == RESP_OKAY) &&
      (req_q.op == CHK_AMO);

  `KUN_ASSERT(reservation_cleared, resv_clear_i |=> !resv_valid_q, clk_i, rst_ni)

  `KUN_ASSERT(error_without_data, (rsp_o.valid && rsp_o.err) |-> (rsp_o.data == '0), clk_i, rst_ni)

  `KUN_ASSERT(response_held, (rsp_o.valid && !rsp_ready_i) |=> (rsp_o.valid && $stable(rsp_o)),
              clk_i, rst_ni)

  `KUN_ASSERT(response_once, (rsp_o.valid && rsp_ready_i) |=> !rsp_o.valid, clk_i, rst_ni)

  // Read stop
  `KUN_ASSERT(no_access_taken_while_stopped, stop_i |-> !(req_valid_i && req_ready_o), clk_i,
              rst_ni)

  `KUN_ASSERT(no_first_read_while_stopped, (ar_valid_o && ar_ready_i) |-> !(stop_i && ar_first_o),
              clk_i, rst_ni)

  `KUN_ASSERT(no_first_write_while_stopped, (aw_valid_o && aw_ready_i) |-> !(stop_i && aw_first_o),
              clk_i, rst_ni)

  `KUN_ASSERT(only_sc_writes_unread, (aw_valid_o && aw_first_o) |-> (req_q.op == CHK_SC), clk_i,
              rst_ni)

  `KUN_ASSERT(dropped_access_unanswered, drop |=> (state_q == AT_IDLE) && !rsp_o.valid, clk_i,
              rst_ni)

  `KUN_COVER(amo_retried, amo_retry, clk_i, rst_ni)

  `KUN_COVER(access_dropped_in_decode, drop && (state_q == AT_DECODE), clk_i, rst_ni)

  `KUN_COVER(access_dropped_in_read, drop && (state_q == AT_READ), clk_i, rst_ni)

  `KUN_COVER(sc_dropped_in_write, drop && (state_q == AT_WRITE), clk_i, rst_ni)

  `KUN_COVER(sc_written_while_stopped,
             stop_i && (req_q.op == CHK_SC) && ((state_q == AT_WDATA) || (state_q == AT_BWAIT)),
             clk_i, rst_ni)

  `KUN_COVER(repeated_read_while_stopped, stop_i && (state_q == AT_READ) && read_sent_q, clk_i,
             rst_ni)

endmodule
