// =============================================================================
// kun_sb_drain.sv
// In-order drain of verified stores as write bursts
// =============================================================================

`include "kun_assert.svh"

module kun_sb_drain
  import kun_pkg::*;
  import kun_sb_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH,
    parameter int unsigned AXI_OUTSTANDING = AXI_MAX_OUTSTAND
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [DEPTH-1:0] entry_valid_i,
    input logic [DEPTH-1:0] entry_verified_i,
    input logic [DEPTH-1:0][SB_ADDR_CODE_W-1:0] entry_addr_i,
    input logic [DEPTH-1:0][2:0] entry_offset_i,
    input kun_size_e [DEPTH-1:0] entry_size_i,
    input logic [DEPTH-1:0][2:0][AXI_STRB_W-1:0] entry_strb_i,
    input logic [DEPTH-1:0][AXI_STRB_W-1:0][SB_LANE_CODE_W-1:0] entry_lane_i,
    input logic [DEPTH-1:0] entry_device_i,
    input kun_epoch_t [DEPTH-1:0] entry_epoch_i,
    input logic [$clog2(DEPTH):0] tail_i,
    output logic read_o,
    output logic read_two_o,
    output logic [$clog2(DEPTH):0] read_ptr_o,
    output logic free_o,
    output logic [$clog2(MAX_BURST_BEATS+1)-1:0] free_count_o,
    output logic wr_burst_valid_o,
    input logic wr_burst_ready_i,
    output kun_wr_burst_t wr_burst_o,
    output logic wr_beat_valid_o,
    input logic wr_beat_ready_i,
    output kun_wr_beat_t wr_beat_o,
    input kun_wr_done_t wr_done_i,
    output kun_err_t ecc_err_o,
    output kun_err_t lane_err_o,
    output kun_err_t bus_err_o,
    output logic corrected_o,
    output logic verified_wait_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned BEAT_DEPTH = 2 * MAX_BURST_BEATS;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned HEADER_DEPTH = 2 * MAX_BURST_BEATS;
  localparam int unsigned HEADER_COUNT_W = $clog2(HEADER_DEPTH + 1);
  localparam int unsigned BEATS_W = $clog2(MAX_BURST_BEATS);
  localparam int unsigned FREE_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned WORD_W = SB_ADDR_DATA_W;
  localparam logic [2:0] LAST_WORD = 3'd7;
  localparam int unsigned WIDE = 2;

  // ---------------------------------------------------------------------------
  // Header read stage
  // ---------------------------------------------------------------------------

  // Bursts are built from the address fields alone, ahead of the data reads,
  // so the beat queue never holds a burst open or cuts it short. Two entries
  // are read per cycle, so the bursts of a verified epoch reach AW well ahead
  // of their beats and start their wait for B early. This read is the issue
  // point of an entry. It waits only for room in the header queue, counting
  // one header for each store in flight and for the open burst. A device
  // store's header is the exception at AW, where it waits for its own beat.

  logic       [         PTR_W-1:0]                     rd_ptr_q;
  logic       [          WIDE-1:0][         IDX_W-1:0] rd_idx;
  logic       [HEADER_COUNT_W-1:0]                     hdr_count;
  logic       [  HEADER_COUNT_W:0]                     hdr_in_flight;
  logic       [          WIDE-1:0]                     head_verified;
  logic       [          WIDE-1:0]                     read;
  logic       [          WIDE-1:0]                     rd_valid_q;
  logic                                                rd_held_q;
  logic       [          WIDE-1:0][SB_ADDR_CODE_W-1:0] rd_addr_q;
  logic       [          WIDE-1:0][               2:0] rd_offset_q;
  kun_size_e  [          WIDE-1:0]                     rd_size_q;
  logic       [          WIDE-1:0]                     rd_device_q;
  kun_epoch_t [          WIDE-1:0]                     rd_epoch_q;
  logic       [          WIDE-1:0]                     dc_valid_q;
  logic                                                open_q;

  always_comb begin
    for (int s = 0; s < WIDE; s++) begin
      rd_idx[s] = IDX_W'(rd_ptr_q[IDX_W-1:0] + IDX_W'(s));
      head_verified[s] = ((rd_ptr_q + PTR_W'(s)) != tail_i) && entry_valid_i[rd_idx[s]] &&
          entry_verified_i[rd_idx[s]];
    end
  end

  assign hdr_in_flight = (HEADER_COUNT_W + 1)'(hdr_count) + (HEADER_COUNT_W + 1)'($countones(
      rd_valid_q
  )) + (HEADER_COUNT_W + 1)'($countones(
      dc_valid_q
  )) + (HEADER_COUNT_W + 1)'(open_q);

  // The second entry is read only with the first, so a slot 1 store is
  // always the younger of the pair.
  assign read[0] = head_verified[0] && (hdr_in_flight < (HEADER_COUNT_W + 1)'(HEADER_DEPTH));
  assign read[1] = head_verified[0] && head_verified[1] &&
      (hdr_in_flight < (HEADER_COUNT_W + 1)'(HEADER_DEPTH - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      rd_valid_q <= '0;
      rd_held_q  <= 1'b0;
    end else begin
      rd_ptr_q   <= rd_ptr_q + PTR_W'(read[0]) + PTR_W'(read[1]);
      rd_valid_q <= read;
      rd_held_q  <= head_verified[0] && !read[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < WIDE; s++) begin
      rd_addr_q[s]   <= entry_addr_i[rd_idx[s]];
      rd_offset_q[s] <= entry_offset_i[rd_idx[s]];
      rd_size_q[s]   <= entry_size_i[rd_idx[s]];
      rd_device_q[s] <= entry_device_i[rd_idx[s]];
      rd_epoch_q[s]  <= entry_epoch_i[rd_idx[s]];
    end
  end

  assign read_o     = read[0];
  assign read_two_o = read[1];
  assign read_ptr_o = rd_ptr_q;

  // ---------------------------------------------------------------------------
  // Header decode stage
  // ---------------------------------------------------------------------------

  logic       [WIDE-1:0][        WORD_W-1:0] word;
  logic       [WIDE-1:0]                     addr_single;
  logic       [WIDE-1:0]                     addr_double;
  logic       [WIDE-1:0][        WORD_W-1:0] dc_word_q;
  logic       [WIDE-1:0][               2:0] dc_offset_q;
  kun_size_e  [WIDE-1:0]                     dc_size_q;
  logic       [WIDE-1:0]                     dc_device_q;
  logic       [WIDE-1:0]                     dc_bad_q;
  logic                                      dc_held_q;
  kun_epoch_t [WIDE-1:0]                     dc_epoch_q;
  logic       [WIDE-1:0]                     addr_bad;
  kun_err_t                                  ecc_err_q;

  // Corrected code words are not kept, only their data fields.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [WIDE-1:0][SB_ADDR_CODE_W-1:0] addr_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < WIDE; s++) begin : g_hdr_dec
    kun_sb_addr_dec u_addr_dec (
        .code_i      (rd_addr_q[s]),
        .addr_o      (word[s]),
        .code_o      (addr_fixed[s]),
        .single_err_o(addr_single[s]),
        .double_err_o(addr_double[s])
    );
  end

  assign addr_bad = rd_valid_q & addr_double;

  // Only the older of two uncorrectable addresses read together is
  // reported, because either one escalates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_valid_q <= '0;
      dc_held_q  <= 1'b0;
      ecc_err_q  <= '0;
    end else begin
      dc_valid_q <= rd_valid_q;
      dc_held_q <= rd_held_q;
      ecc_err_q <= '{
          valid: |addr_bad,
          cause: ERR_SB_ECC,
          field: FLD_NONE,
          epoch: addr_bad[0] ? rd_epoch_q[0] : rd_epoch_q[1],
          addr: addr_bad[0] ? {word[0], rd_offset_q[0]} : {word[1], rd_offset_q[1]}
      };
    end
  end

  always_ff @(posedge clk_i) begin
    dc_word_q   <= word;
    dc_offset_q <= rd_offset_q;
    dc_size_q   <= rd_size_q;
    dc_device_q <= rd_device_q;
    dc_bad_q    <= addr_double;
    dc_epoch_q  <= rd_epoch_q;
  end

  assign ecc_err_o = ecc_err_q;

  // ---------------------------------------------------------------------------
  // Burst build
  // ---------------------------------------------------------------------------

  // The two stores of a cycle are taken in order. A burst stays open while
  // each next store falls on the next word of the same block. It closes when
  // a store does not join, when it reaches the last word of the block, or in
  // the first cycle without a verified store to read. A gap left by a full
  // header queue keeps it open. A store with an uncorrectable address forms
  // a burst of its own marked for drop, like a device store, so that no
  // other store shares its header. Each store closes at most one burst, so
  // at most two headers are queued per cycle.

  logic                                open_d;
  logic           [       PADDR_W-1:0] open_addr_q;
  logic           [       PADDR_W-1:0] open_addr_d;
  logic           [               2:0] open_last_q;
  logic           [               2:0] open_last_d;
  logic           [       BEATS_W-1:0] open_beats_q;
  logic           [       BEATS_W-1:0] open_beats_d;
  kun_size_e                           open_size_q;
  kun_size_e                           open_size_d;
  logic                                open_device_q;
  logic                                open_device_d;
  logic                                open_drop_q;
  logic                                open_drop_d;
  kun_epoch_t                          open_epoch_q;
  kun_epoch_t                          open_epoch_d;
  logic           [          WIDE-1:0] join_open;
  logic           [$clog2(WIDE+1)-1:0] hdr_pushes;
  kun_sb_header_t [          WIDE-1:0] hdr_in;
  logic                                hdr_valid;
  logic                                hdr_pop;
  kun_sb_header_t                      hdr_out;
  kun_wr_burst_t                       hdr_head;

  function automatic kun_wr_burst_t make_burst(
      input logic [PADDR_W-1:0] addr, input logic [BEATS_W-1:0] beats_m1, input kun_size_e size,
      input logic device, input kun_epoch_t epoch);
    kun_wr_burst_t burst;
    burst.addr     = (beats_m1 == '0) ? addr : {addr[PADDR_W-1:3], 3'b000};
    burst.beats_m1 = beats_m1;
    burst.size     = (beats_m1 == '0) ? size : SIZE_D;
    burst.device   = device;
    burst.epoch    = epoch;
    return burst;
  endfunction

  always_comb begin
    logic was_open;

    was_open      = 1'b0;
    open_d        = open_q;
    open_addr_d   = open_addr_q;
    open_last_d   = open_last_q;
    open_beats_d  = open_beats_q;
    open_size_d   = open_size_q;
    open_device_d = open_device_q;
    open_drop_d   = open_drop_q;
    open_epoch_d  = open_epoch_q;
    join_open     = '0;
    hdr_pushes    = '0;
    hdr_in        = '0;

    for (int s = 0; s < WIDE; s++) begin
      if (dc_valid_q[s]) begin
        join_open[s] = open_d && !open_device_d && !dc_device_q[s] && !open_drop_d &&
            !dc_bad_q[s] && (dc_word_q[s][WORD_W-1:3] == open_addr_d[PADDR_W-1:6]) &&
            (open_last_d != LAST_WORD) && (dc_word_q[s][2:0] == open_last_d + 3'd1);
        if (join_open[s]) begin
          open_last_d  = dc_word_q[s][2:0];
          open_beats_d = open_beats_d + 1'b1;
          if (dc_word_q[s][2:0] == LAST_WORD) begin
            hdr_in[hdr_pushes] = '{
                drop: open_drop_d,
                burst:
                make_burst
                (
                  open_addr_d, open_beats_d, open_size_d, open_device_d, open_epoch_d
                )
            };
            hdr_pushes = hdr_pushes + 1'b1;
            open_d = 1'b0;
          end
        end else begin
          was_open = open_d;
          if (open_d) begin
            hdr_in[hdr_pushes] = '{
                drop: open_drop_d,
                burst:
                make_burst
                (
                  open_addr_d, open_beats_d, open_size_d, open_device_d, open_epoch_d
                )
            };
            hdr_pushes = hdr_pushes + 1'b1;
          end
          open_d        = 1'b1;
          open_addr_d   = {dc_word_q[s], dc_offset_q[s]};
          open_last_d   = dc_word_q[s][2:0];
          open_beats_d  = '0;
          open_size_d   = dc_size_q[s];
          open_device_d = dc_device_q[s];
          open_drop_d   = dc_bad_q[s];
          open_epoch_d  = dc_epoch_q[s];
          // Without an open burst the new store can close at once.
          if (!was_open && (dc_device_q[s] || dc_bad_q[s] || (dc_word_q[s][2:0] == LAST_WORD)))
          begin
            hdr_in[hdr_pushes] = '{
                drop: dc_bad_q[s],
                burst: make_burst(open_addr_d, '0, dc_size_q[s], dc_device_q[s], dc_epoch_q[s])
            };
            hdr_pushes = hdr_pushes + 1'b1;
            open_d = 1'b0;
          end
        end
      end
    end

    if ((dc_valid_q == '0) && open_q && !dc_held_q) begin
      hdr_in[0] = '{
          drop: open_drop_q,
          burst: make_burst(open_addr_q, open_beats_q, open_size_q, open_device_q, open_epoch_q)
      };
      hdr_pushes = 1;
      open_d = 1'b0;
    end
  end

  // Open burst
  // Its fields are reset with open_q, so a netlist that starts at X gives a
  // known header for the first burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_addr_q   <= '0;
      open_last_q   <= '0;
      open_beats_q  <= '0;
      open_size_q   <= SIZE_B;
      open_device_q <= 1'b0;
      open_drop_q   <= 1'b0;
      open_epoch_q  <= '0;
    end else begin
      open_q        <= open_d;
      open_addr_q   <= open_addr_d;
      open_last_q   <= open_last_d;
      open_beats_q  <= open_beats_d;
      open_size_q   <= open_size_d;
      open_device_q <= open_device_d;
      open_drop_q   <= open_drop_d;
      open_epoch_q  <= open_epoch_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Header queue
  // ---------------------------------------------------------------------------

  // Flop queue that takes up to two headers per cycle
  localparam int unsigned HEADER_PTR_W = $clog2(HEADER_DEPTH);

  kun_sb_header_t [  HEADER_DEPTH-1:0] hq_mem_q;
  logic           [  HEADER_PTR_W-1:0] hq_wr_q;
  logic           [  HEADER_PTR_W-1:0] hq_rd_q;
  logic           [HEADER_COUNT_W-1:0] hq_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hq_wr_q    <= '0;
      hq_rd_q    <= '0;
      hq_count_q <= '0;
    end else begin
      hq_wr_q    <= hq_wr_q + HEADER_PTR_W'(hdr_pushes);
      hq_rd_q    <= hq_rd_q + HEADER_PTR_W'(hdr_pop);
      hq_count_q <= hq_count_q + HEADER_COUNT_W'(hdr_pushes) - HEADER_COUNT_W'(hdr_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < WIDE; k++) begin
      if (32'(hdr_pushes) > k) begin
        hq_mem_q[HEADER_PTR_W'(hq_wr_q+HEADER_PTR_W'(k))] <= hdr_in[k];
      end
    end
  end

  assign hdr_count = hq_count_q;
  assign hdr_valid = hq_count_q != '0;
  assign hdr_out   = hq_mem_q[hq_rd_q];

  // ---------------------------------------------------------------------------
  // Beat read stage
  // ---------------------------------------------------------------------------

  // Data follows the header reads over the entries already issued, and an
  // entry is read only with room for its beat downstream.

  logic [PTR_W-1:0] beat_ptr_q;
  logic [IDX_W-1:0] beat_idx;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic [BEAT_COUNT_W+1:0] beat_in_flight;
  logic beat_read;
  logic fetch_valid_q;
  logic [SB_ADDR_CODE_W-1:0] fetch_addr_q;
  logic [2:0] fetch_offset_q;
  logic [2:0][LANES-1:0] fetch_strb_q;
  logic [LANES-1:0][SB_LANE_CODE_W-1:0] fetch_lane_q;
  logic fetch_device_q;
  kun_epoch_t fetch_epoch_q;
  logic check_valid_q;

  assign beat_idx = beat_ptr_q[IDX_W-1:0];
  assign beat_in_flight = (BEAT_COUNT_W + 2)'(beat_count) + (BEAT_COUNT_W + 2)'(fetch_valid_q) +
      (BEAT_COUNT_W + 2)'(check_valid_q);
  assign beat_read = (beat_ptr_q != rd_ptr_q) && (beat_in_flight < (BEAT_COUNT_W + 2)'(BEAT_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_ptr_q    <= '0;
      fetch_valid_q <= 1'b0;
    end else begin
      beat_ptr_q    <= beat_ptr_q + PTR_W'(beat_read);
      fetch_valid_q <= beat_read;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_addr_q   <= entry_addr_i[beat_idx];
    fetch_offset_q <= entry_offset_i[beat_idx];
    fetch_strb_q   <= entry_strb_i[beat_idx];
    fetch_lane_q   <= entry_lane_i[beat_idx];
    fetch_device_q <= entry_device_i[beat_idx];
    fetch_epoch_q  <= entry_epoch_i[beat_idx];
  end

  // ---------------------------------------------------------------------------
  // Beat decode stage
  // ---------------------------------------------------------------------------

  // The header of a normal store's burst may already be out, so a normal
  // store with an uncorrectable written byte keeps its beat with every strobe
  // low. A device register can act on a write without strobes, so such a
  // device store's beat is marked for drop instead, and its header, which
  // waits for the beat, leaves without a write. The address decode here
  // serves only the report.

  logic [WORD_W-1:0] fetch_word;
  logic [LANES-1:0][SB_LANE_DATA_W-1:0] lane_data;
  logic [LANES-1:0] lane_single;
  logic [LANES-1:0] lane_double;
  logic [LANES-1:0] strb;
  logic strb_differ;
  logic lane_bad;
  logic [AXI_DATA_W-1:0] check_data_q;
  logic [LANES-1:0] check_strb_q;
  logic check_drop_q;
  kun_err_t lane_err_q;

  // Only the address field of this decode is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SB_ADDR_CODE_W-1:0] fetch_addr_fixed;
  logic fetch_addr_single;
  logic fetch_addr_double;
  logic [LANES-1:0][SB_LANE_CODE_W-1:0] lane_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  kun_sb_addr_dec u_beat_addr_dec (
      .code_i      (fetch_addr_q),
      .addr_o      (fetch_word),
      .code_o      (fetch_addr_fixed),
      .single_err_o(fetch_addr_single),
      .double_err_o(fetch_addr_double)
  );

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    kun_sb_lane_dec u_dec (
        .code_i      (fetch_lane_q[b]),
        .data_o      (lane_data[b]),
        .code_o      (lane_fixed[b]),
        .single_err_o(lane_single[b]),
        .double_err_o(lane_double[b])
    );
  end

  assign strb = (fetch_strb_q[0] & fetch_strb_q[1]) | (fetch_strb_q[0] & fetch_strb_q[2]) |
      (fetch_strb_q[1] & fetch_strb_q[2]);
  assign strb_differ = (fetch_strb_q[0] != fetch_strb_q[1]) || (fetch_strb_q[0] != fetch_strb_q[2]);
  assign lane_bad = |(lane_double & strb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      lane_err_q    <= '0;
    end else begin
      check_valid_q <= fetch_valid_q;
      lane_err_q <= '{
          valid: fetch_valid_q && lane_bad,
          cause: ERR_SB_ECC,
          field: FLD_NONE,
          epoch: fetch_epoch_q,
          addr: {fetch_word, fetch_offset_q}
      };
    end
  end

  always_ff @(posedge clk_i) begin
    check_data_q <= lane_data;
    check_strb_q <= lane_bad ? '0 : strb;
    check_drop_q <= lane_bad && fetch_device_q;
  end

  assign lane_err_o = lane_err_q;
  assign corrected_o = (|(rd_valid_q & addr_single)) ||
      (fetch_valid_q && ((|(lane_single & strb)) || strb_differ));

  // ---------------------------------------------------------------------------
  // Queues toward the bus
  // ---------------------------------------------------------------------------

  // Headers and beats are queued apart and meet again on W. A dropped
  // store's beat is queued too and is discarded with its header. A device
  // header leaves only once every older beat has been written and its own
  // beat heads the beat queue, so its beat's drop mark is known at AW.

  kun_sb_beat_t               beat_in;
  logic                       beat_valid;
  logic                       beat_pop;
  kun_sb_beat_t               beat_head;
  logic                       len_ready;
  logic                       len_valid;
  logic                       len_pop;
  logic         [BEATS_W-1:0] len_head;
  logic                       done_ready;
  logic                       done_valid;
  logic         [ FREE_W-1:0] done_head;
  logic                       head_beat;
  logic                       device_drop;
  logic                       device_ready;
  logic                       drop_head;
  logic                       aw_fire;
  logic                       drop_fire;
  logic                       w_fire;
  logic                       w_last;
  logic         [BEATS_W-1:0] w_count_q;

  kun_fifo #(
      .WIDTH($bits(kun_sb_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(check_valid_q),
      .push_ready_o(),
      .push_data_i (beat_in),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat_head),
      .count_o     (beat_count),
      .empty_o     (),
      .full_o      ()
  );

  assign beat_in = '{data: check_data_q, strb: check_strb_q, drop: check_drop_q};

  // Lengths of bursts whose address is out and whose data is not
  kun_fifo #(
      .WIDTH(BEATS_W),
      .DEPTH(AXI_OUTSTANDING)
  ) u_length (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_fire),
      .push_ready_o(len_ready),
      .push_data_i (hdr_head.beats_m1),
      .pop_valid_o (len_valid),
      .pop_ready_i (len_pop),
      .pop_data_o  (len_head),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  // Entry counts of bursts waiting for their write response
  kun_fifo #(
      .WIDTH(FREE_W),
      .DEPTH(AXI_OUTSTANDING)
  ) u_outstanding (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_fire),
      .push_ready_o(done_ready),
      .push_data_i (FREE_W'(hdr_head.beats_m1) + FREE_W'(1)),
      .pop_valid_o (done_valid),
      .pop_ready_i (wr_done_i.valid),
      .pop_data_o  (done_head),
      .count_o     (),
      .empty_o     (),
      .full_o      ()
  );

  // Beat of the head header, once no older burst owes data
  assign head_beat        = beat_valid && !len_valid;
  assign device_drop      = hdr_head.device && head_beat && beat_head.drop;
  assign device_ready     = !hdr_head.device || (head_beat && !beat_head.drop);

  // Write address
  assign hdr_head         = hdr_out.burst;
  assign wr_burst_valid_o = hdr_valid && !hdr_out.drop && done_ready && len_ready && device_ready;
  assign wr_burst_o       = hdr_head;
  assign aw_fire          = wr_burst_valid_o && wr_burst_ready_i;

  // A dropped store leaves once every older write has been acknowledged, so
  // it is freed in order and no write response can fall in the same cycle.
  // Its beat is then at the head of the beat queue.
  assign drop_head        = hdr_out.drop || device_drop;
  assign drop_fire        = hdr_valid && drop_head && !done_valid && head_beat;
  assign hdr_pop          = aw_fire || drop_fire;

  // Write data, only for bursts whose address is out
  assign wr_beat_valid_o  = beat_valid && len_valid;
  assign w_last           = w_count_q == len_head;
  assign wr_beat_o        = '{data: beat_head.data, strb: beat_head.strb, last: w_last};
  assign w_fire           = wr_beat_valid_o && wr_beat_ready_i;
  assign beat_pop         = w_fire || drop_fire;
  assign len_pop          = w_fire && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_fire) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  // A response with no burst outstanding frees nothing, and the assertion
  // below reports it.
  assign free_o = (wr_done_i.valid && done_valid) || drop_fire;
  assign free_count_o = drop_fire ? FREE_W'(1) : done_head;

  assign bus_err_o = '{
          valid: wr_done_i.valid && wr_done_i.err,
          cause: ERR_BUS_WRITE,
          field: FLD_NONE,
          epoch: wr_done_i.epoch,
          addr: wr_done_i.addr
      };

  // ---------------------------------------------------------------------------
  // Verified store short of the bus
  // ---------------------------------------------------------------------------

  // Registered, so the flag describes the cycle before, like the bus unit's
  // write hold flags it is paired with for the stall counters.
  logic verified_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verified_wait_q <= 1'b0;
    end else begin
      verified_wait_q <= head_verified[0] || (|rd_valid_q) || (|dc_valid_q) || open_q || hdr_valid;
    end
  end

  assign verified_wait_o = verified_wait_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Header and beat reads
  `KUN_ASSERT(pair_in_order, (rd_valid_q != 2'b10) && (dc_valid_q != 2'b10), clk_i, rst_ni)

  `KUN_ASSERT(header_room, (32'(hq_count_q) + 32'(hdr_pushes)) <= HEADER_DEPTH, clk_i, rst_ni)

  `KUN_ASSERT(header_pop_held, hdr_pop |-> hdr_valid, clk_i, rst_ni)

  `KUN_ASSERT(beat_room, check_valid_q |-> (beat_count < BEAT_COUNT_W'(BEAT_DEPTH)), clk_i, rst_ni)

  `KUN_ASSERT(beat_behind_header, (rd_ptr_q - beat_ptr_q) <= PTR_W'(DEPTH), clk_i, rst_ni)

  `KUN_ASSERT(held_gap_keeps_open,
              (open_q && (dc_valid_q == '0) && dc_held_q) |-> (hdr_pushes == '0), clk_i, rst_ni)

  `KUN_ASSERT(bad_beat_no_strobe, lane_err_q.valid |-> (check_valid_q && (check_strb_q == '0)),
              clk_i, rst_ni)

  // Bursts
  for (genvar k = 0; k < WIDE; k++) begin : g_hdr_assert
    `KUN_ASSERT(burst_in_block,
                (hdr_pushes > k) |-> ({1'b0, hdr_in[k].burst.addr[5:3]} +
                                {1'b0, hdr_in[k].burst.beats_m1} <= 4'd7),
                clk_i, rst_ni)

    `KUN_ASSERT(device_single,
                ((hdr_pushes > k) && hdr_in[k].burst.device) |-> (hdr_in[k].burst.beats_m1 == '0),
                clk_i, rst_ni)

    `KUN_ASSERT(bad_store_alone, (dc_valid_q[k] && dc_bad_q[k]) |-> !join_open[k], clk_i, rst_ni)
  end

  `KUN_ASSERT(drop_alone, drop_fire |-> (!wr_done_i.valid && (hdr_head.beats_m1 == '0)), clk_i,
              rst_ni)

  `KUN_ASSERT(drop_never_written, (hdr_valid && hdr_out.drop) |-> !wr_burst_valid_o, clk_i, rst_ni)

  `KUN_ASSERT(device_after_beat,
              (wr_burst_valid_o && hdr_head.device) |-> (head_beat && !beat_head.drop), clk_i,
              rst_ni)

  `KUN_ASSERT(dropped_beat_unwritten, wr_beat_valid_o |-> !beat_head.drop, clk_i, rst_ni)

  `KUN_ASSERT(done_for_issued_burst, wr_done_i.valid |-> done_valid, clk_i, rst_ni)

  `KUN_ASSERT(aw_stable, (wr_burst_valid_o && !wr_burst_ready_i) |=> (wr_burst_valid_o && $stable
                         (wr_burst_o)), clk_i, rst_ni)

  `KUN_ASSERT(w_stable, (wr_beat_valid_o && !wr_beat_ready_i) |=> (wr_beat_valid_o && $stable
                        (wr_beat_o)), clk_i, rst_ni)

  `KUN_COVER(full_burst, aw_fire && (wr_burst_o.beats_m1 == 3'd7), clk_i, rst_ni)

  `KUN_COVER(header_before_beats, aw_fire && (beat_count == '0), clk_i, rst_ni)

  `KUN_COVER(held_gap, open_q && (dc_valid_q == '0) && dc_held_q, clk_i, rst_ni)

  `KUN_COVER(two_headers, hdr_pushes == 2'd2, clk_i, rst_ni)

  `KUN_COVER(bad_beat_written, w_fire && (wr_beat_o.strb == '0), clk_i, rst_ni)

  `KUN_COVER(device_dropped, drop_fire && device_drop, clk_i, rst_ni)

endmodule
