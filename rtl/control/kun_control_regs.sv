// =============================================================================
// kun_control_regs.sv
// APB4 access, register decode and configuration
// =============================================================================

module kun_control_regs
  import kun_pkg::*;
  import kun_control_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = SB_DEPTH
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     psel_i,
    input  logic                                                     penable_i,
    input  logic                                                     pwrite_i,
    input  logic                [         APB_ADDR_W-1:0]            paddr_i,
    input  logic                [         APB_DATA_W-1:0]            pwdata_i,
    input  logic                [         APB_STRB_W-1:0]            pstrb_i,
    output logic                [         APB_DATA_W-1:0]            prdata_o,
    output logic                                                     pready_o,
    output logic                                                     pslverr_o,
    output kun_cfg_t                                                 cfg_o,
    // CTRL write pulses
    output logic                                                     start_o,
    output logic                                                     selftest_o,
    output logic                                                     err_clear_o,
    output logic                                                     cnt_clear_o,
    output logic                                                     bus_clear_o,
    // Read-only values
    input  kun_control_status_t                                      status_i,
    input  kun_err_t                                                 first_err_i,
    input  logic                [$clog2(NUM_ERR_SRC)-1:0]            first_src_i,
    input  logic                [              CNT_W-1:0]            err_count_i,
    input  logic                [            PADDR_W-1:0]            bus_addr_i,
    input  kun_epoch_t                                               bus_epoch_i,
    input  kun_rollback_log_t                                        rollback_log_i,
    input  logic                [          NUM_COUNT-1:0][CNT_W-1:0] count_i,
    input  kun_pwr_e            [          NUM_SLOTS-1:0]            bank_pwr_i
);

  `include "kun_assert.svh"

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SKEW = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOCK_PC_LO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOCK_PC_HI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPLIT_PC0_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPLIT_PC0_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPLIT_PC1_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPLIT_PC1_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIST_MIN = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIST_MAX = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_MARK1 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_MARK2 = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_UTIL_MARKS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_STORE_THRESH = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_STORE_AGE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY_LIMIT = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CRC_WATCHDOG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACK_TIMEOUT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INFO = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUS_ERR_ADDR_LO = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUS_ERR_ADDR_HI = 12'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROLLBACK_LOG = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_STATE = 12'h180;

  // Device ranges at 0x080 + 16 n, counters from 0x120 to 0x17C
  localparam logic [4:0] DEV_PAGE = 5'b0_0001;
  localparam logic [4:0] CNT_PAGE = 5'b0_0010;
  localparam logic [4:0] CNT_FIRST_WORD = 5'd8;
  localparam logic [4:0] CNT_HOLE_SLOT = 5'd15;
  localparam int unsigned CNT_IDX_W = $clog2(NUM_COUNT);

  localparam logic [1:0] DEV_BASE_LO = 2'd0;
  localparam logic [1:0] DEV_BASE_HI = 2'd1;
  localparam logic [1:0] DEV_LIMIT_LO = 2'd2;
  localparam logic [1:0] DEV_LIMIT_HI = 2'd3;
  localparam int unsigned DEV_ENABLE_BIT = 31;

  // ---------------------------------------------------------------------------
  // Register fields and values
  // ---------------------------------------------------------------------------

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B55_0100;

  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_SELFTEST = 1;
  localparam int unsigned CTRL_ERR_CLR = 2;
  localparam int unsigned CTRL_CNT_CLR = 3;
  localparam int unsigned CTRL_BUSERR_CLR = 4;

  localparam logic [1:0] MODE_ILLEGAL = 2'd3;
  localparam int unsigned UTIL_CB_LSB = 0;
  localparam int unsigned UTIL_CB_W = 4;
  localparam int unsigned UTIL_SB_LSB = 16;
  localparam int unsigned UTIL_SB_W = SB_IDX_W + 1;

  // The threshold limit and both resets follow a reduced store buffer. At
  // the default depth they are the register table's 48, 32 and 48.
  localparam int unsigned THRESH_MAX = SB_ENTRIES - SB_HELD_STORES;
  localparam int unsigned THRESH_RESET =
      (STORE_THRESH_RESET < THRESH_MAX) ? STORE_THRESH_RESET : THRESH_MAX;
  localparam int unsigned SB_MARK_RESET = SB_ENTRIES * 3 / 4;
  localparam int unsigned ERR_VALID_BIT = 31;

  localparam kun_cfg_t CFG_RESET = '{
      mode_req: MODE_SPLIT,
      skew: SKEW_W'(2),
      lock_entry_pc: XLEN'(64'h8000_0000),
      split_entry_pc: {XLEN'(64'h8000_0000), XLEN'(64'h8000_0000)},
      dist_min: CNT_W'(128),
      dist_max: CNT_W'(1024),
      mark1: CNT_W'(8),
      mark2: CNT_W'(32),
      cb_util_mark: 4'd6,
      sb_util_mark: UTIL_SB_W'(SB_MARK_RESET),
      store_thresh: 6'(THRESH_RESET),
      store_age_limit: CYCLE_LIMIT_W'(256),
      retry_limit: 8'd3,
      crc_watchdog: CYCLE_LIMIT_W'(512),
      ack_timeout: CYCLE_LIMIT_W'(1024),
      dev_enable: '0,
      dev_base: '0,
      dev_limit: '0,
      irq_bus_err_en: 1'b1
  };

  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  kun_cfg_t                  cfg_d;
  kun_cfg_t                  cfg_q;
  logic                      pready_q;
  logic                      pslverr_q;
  logic     [APB_DATA_W-1:0] prdata_q;

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  // Address, data and strobes are taken in the SETUP cycle, and the transfer
  // is decoded from those copies in its first ACCESS cycle, so no port drives
  // the decode. It completes in the second ACCESS cycle from the registered
  // read data and error.
  logic                      setup_q;
  logic                      pwrite_q;
  logic     [APB_ADDR_W-1:0] paddr_q;
  logic     [APB_DATA_W-1:0] pwdata_q;
  logic     [APB_STRB_W-1:0] pstrb_q;
  logic                      access;
  logic                      wr_en;
  logic                      apb_err;
  logic     [APB_DATA_W-1:0] wmask;
  logic     [APB_DATA_W-1:0] ctrl_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q  <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q  <= '0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
    end else begin
      setup_q <= psel_i && !penable_i;
      if (psel_i && !penable_i) begin
        pwrite_q <= pwrite_i;
        paddr_q  <= paddr_i;
        pwdata_q <= pwdata_i;
        pstrb_q  <= pstrb_i;
      end
    end
  end

  assign access = setup_q;

  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      wmask[lane*8+:8] = {8{pstrb_q[lane]}};
    end
  end

  assign ctrl_bits = pwdata_q & wmask;

  // ---------------------------------------------------------------------------
  // Values after a byte-merged write
  // ---------------------------------------------------------------------------

  logic [APB_DATA_W-1:0] util_marks_cur;

  always_comb begin
    util_marks_cur = '0;
    util_marks_cur[UTIL_CB_LSB+:UTIL_CB_W] = cfg_q.cb_util_mark;
    util_marks_cur[UTIL_SB_LSB+:UTIL_SB_W] = cfg_q.sb_util_mark;
  end

  // Only the implemented bits of each merged value are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] mode_new;
  logic [APB_DATA_W-1:0] skew_new;
  logic [APB_DATA_W-1:0] dist_min_new;
  logic [APB_DATA_W-1:0] dist_max_new;
  logic [APB_DATA_W-1:0] store_thresh_new;
  logic [APB_DATA_W-1:0] store_age_new;
  logic [APB_DATA_W-1:0] util_marks_new;
  logic [APB_DATA_W-1:0] retry_limit_new;
  logic [APB_DATA_W-1:0] crc_watchdog_new;
  logic [APB_DATA_W-1:0] ack_timeout_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mode_new = merge_bytes(APB_DATA_W'(cfg_q.mode_req), pwdata_q, pstrb_q);
  assign skew_new = merge_bytes(APB_DATA_W'(cfg_q.skew), pwdata_q, pstrb_q);
  assign dist_min_new = merge_bytes(cfg_q.dist_min, pwdata_q, pstrb_q);
  assign dist_max_new = merge_bytes(cfg_q.dist_max, pwdata_q, pstrb_q);
  assign store_thresh_new = merge_bytes(APB_DATA_W'(cfg_q.store_thresh), pwdata_q, pstrb_q);
  assign util_marks_new = merge_bytes(util_marks_cur, pwdata_q, pstrb_q);
  assign retry_limit_new = merge_bytes(APB_DATA_W'(cfg_q.retry_limit), pwdata_q, pstrb_q);
  assign store_age_new = merge_bytes(APB_DATA_W'(cfg_q.store_age_limit), pwdata_q, pstrb_q);
  assign crc_watchdog_new = merge_bytes(APB_DATA_W'(cfg_q.crc_watchdog), pwdata_q, pstrb_q);
  assign ack_timeout_new = merge_bytes(APB_DATA_W'(cfg_q.ack_timeout), pwdata_q, pstrb_q);

  // ---------------------------------------------------------------------------
  // Decode and read mux
  // ---------------------------------------------------------------------------

  logic                  addr_hit;
  logic                  addr_ro;
  logic                  wr_illegal;
  logic [APB_DATA_W-1:0] rd_data;
  logic [           2:0] dev_index;
  logic [           4:0] cnt_slot;
  logic [ CNT_IDX_W-1:0] cnt_index;

  assign dev_index = paddr_q[6:4];
  assign cnt_slot = paddr_q[6:2] - CNT_FIRST_WORD;
  assign cnt_index = (cnt_slot > CNT_HOLE_SLOT) ? CNT_IDX_W'(cnt_slot - 5'd1) :
      CNT_IDX_W'(cnt_slot);

  always_comb begin
    addr_hit   = 1'b1;
    addr_ro    = 1'b0;
    wr_illegal = 1'b0;
    rd_data    = '0;
    unique case (paddr_q)
      ADDR_ID: begin
        addr_ro = 1'b1;
        rd_data = ID_VALUE;
      end
      ADDR_CTRL: begin
        rd_data = '0;
      end
      ADDR_MODE: begin
        rd_data    = APB_DATA_W'(cfg_q.mode_req);
        wr_illegal = status_i.mode_busy || (mode_new[1:0] == MODE_ILLEGAL);
      end
      ADDR_STATUS: begin
        addr_ro = 1'b1;
        rd_data = APB_DATA_W'(status_i);
      end
      ADDR_SKEW: begin
        rd_data = APB_DATA_W'(cfg_q.skew);
        wr_illegal = status_i.mode_busy || (skew_new[SKEW_W-1:0] == '0) ||
            (skew_new[SKEW_W-1:0] > SKEW_W'(MAX_SKEW));
      end
      ADDR_IRQ_EN: begin
        rd_data = APB_DATA_W'(cfg_q.irq_bus_err_en);
      end
      ADDR_LOCK_PC_LO: begin
        rd_data = cfg_q.lock_entry_pc[31:0];
      end
      ADDR_LOCK_PC_HI: begin
        rd_data = cfg_q.lock_entry_pc[63:32];
      end
      ADDR_SPLIT_PC0_LO: begin
        rd_data = cfg_q.split_entry_pc[0][31:0];
      end
      ADDR_SPLIT_PC0_HI: begin
        rd_data = cfg_q.split_entry_pc[0][63:32];
      end
      ADDR_SPLIT_PC1_LO: begin
        rd_data = cfg_q.split_entry_pc[1][31:0];
      end
      ADDR_SPLIT_PC1_HI: begin
        rd_data = cfg_q.split_entry_pc[1][63:32];
      end
      ADDR_DIST_MIN: begin
        rd_data    = cfg_q.dist_min;
        wr_illegal = dist_min_new == '0;
      end
      ADDR_DIST_MAX: begin
        rd_data    = cfg_q.dist_max;
        wr_illegal = dist_max_new < cfg_q.dist_min;
      end
      ADDR_MARK1: begin
        rd_data = cfg_q.mark1;
      end
      ADDR_MARK2: begin
        rd_data = cfg_q.mark2;
      end
      ADDR_UTIL_MARKS: begin
        rd_data = util_marks_cur;
        wr_illegal = (util_marks_new[UTIL_CB_LSB+:UTIL_CB_W] == '0) ||
            (util_marks_new[UTIL_CB_LSB+:UTIL_CB_W] > UTIL_CB_W'(NUM_SLOTS)) ||
            (util_marks_new[UTIL_SB_LSB+:UTIL_SB_W] == '0) ||
            (util_marks_new[UTIL_SB_LSB+:UTIL_SB_W] > UTIL_SB_W'(SB_ENTRIES));
      end
      ADDR_STORE_THRESH: begin
        rd_data = APB_DATA_W'(cfg_q.store_thresh);
        wr_illegal = (store_thresh_new[5:0] == '0) || (store_thresh_new[5:0] > 6'(THRESH_MAX));
      end
      ADDR_STORE_AGE: begin
        rd_data = APB_DATA_W'(cfg_q.store_age_limit);
      end
      ADDR_RETRY_LIMIT: begin
        rd_data    = APB_DATA_W'(cfg_q.retry_limit);
        wr_illegal = retry_limit_new[7:0] == '0;
      end
      ADDR_CRC_WATCHDOG: begin
        rd_data = APB_DATA_W'(cfg_q.crc_watchdog);
      end
      ADDR_ACK_TIMEOUT: begin
        rd_data = APB_DATA_W'(cfg_q.ack_timeout);
      end
      ADDR_ERR_INFO: begin
        addr_ro = 1'b1;
        rd_data[ERR_VALID_BIT] = first_err_i.valid;
        rd_data[15:0] = {4'(first_src_i), first_err_i.epoch, first_err_i.field, first_err_i.cause};
      end
      ADDR_ERR_ADDR_LO: begin
        addr_ro = 1'b1;
        rd_data = first_err_i.addr[31:0];
      end
      ADDR_ERR_ADDR_HI: begin
        addr_ro = 1'b1;
        rd_data = APB_DATA_W'(first_err_i.addr[PADDR_W-1:32]);
      end
      ADDR_ERR_COUNT: begin
        addr_ro = 1'b1;
        rd_data = err_count_i;
      end
      ADDR_BUS_ERR_ADDR_LO: begin
        addr_ro = 1'b1;
        rd_data = bus_addr_i[31:0];
      end
      ADDR_BUS_ERR_ADDR_HI: begin
        addr_ro = 1'b1;
        rd_data = APB_DATA_W'({bus_epoch_i, bus_addr_i[PADDR_W-1:32]});
      end
      ADDR_ROLLBACK_LOG: begin
        addr_ro = 1'b1;
        rd_data[ERR_VALID_BIT] = rollback_log_i.valid;
        rd_data[11:0] = {rollback_log_i.epochs, rollback_log_i.open, rollback_log_i.target};
      end
      ADDR_BANK_STATE: begin
        addr_ro = 1'b1;
        rd_data = APB_DATA_W'(bank_pwr_i);
      end
      default: begin
        if (paddr_q[1:0] != 2'b00) begin
          addr_hit = 1'b0;
        end else if (paddr_q[11:7] == DEV_PAGE) begin
          unique case (paddr_q[3:2])
            DEV_BASE_LO:  rd_data = cfg_q.dev_base[dev_index][31:0];
            DEV_BASE_HI: begin
              rd_data[DEV_ENABLE_BIT] = cfg_q.dev_enable[dev_index];
              rd_data[PADDR_W-33:0]   = cfg_q.dev_base[dev_index][PADDR_W-1:32];
            end
            DEV_LIMIT_LO: rd_data = cfg_q.dev_limit[dev_index][31:0];
            DEV_LIMIT_HI: rd_data = APB_DATA_W'(cfg_q.dev_limit[dev_index][PADDR_W-1:32]);
          endcase
        end else if (paddr_q[11:7] == CNT_PAGE && paddr_q[6:2] >= CNT_FIRST_WORD &&
                     cnt_slot != CNT_HOLE_SLOT) begin
          addr_ro = 1'b1;
          rd_data = count_i[cnt_index];
        end else begin
          addr_hit = 1'b0;
        end
      end
    endcase
  end

  assign apb_err = access && (!addr_hit || (pwrite_q && (addr_ro || wr_illegal)));
  assign wr_en   = access && pwrite_q && addr_hit && !addr_ro && !wr_illegal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= apb_err;
      prdata_q  <= (access && !pwrite_q && addr_hit) ? rd_data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  always_comb begin
    cfg_d = cfg_q;
    if (wr_en) begin
      unique case (paddr_q)
        ADDR_MODE: cfg_d.mode_req = kun_mode_e'(mode_new[1:0]);
        ADDR_SKEW: cfg_d.skew = skew_new[SKEW_W-1:0];
        ADDR_IRQ_EN: begin
          cfg_d.irq_bus_err_en = pstrb_q[0] ? pwdata_q[0] : cfg_q.irq_bus_err_en;
        end
        ADDR_LOCK_PC_LO: begin
          cfg_d.lock_entry_pc[31:0] = merge_bytes(cfg_q.lock_entry_pc[31:0], pwdata_q, pstrb_q);
        end
        ADDR_LOCK_PC_HI: begin
          cfg_d.lock_entry_pc[63:32] = merge_bytes(cfg_q.lock_entry_pc[63:32], pwdata_q, pstrb_q);
        end
        ADDR_SPLIT_PC0_LO: begin
          cfg_d.split_entry_pc[0][31:0] =
              merge_bytes(cfg_q.split_entry_pc[0][31:0], pwdata_q, pstrb_q);
        end
        ADDR_SPLIT_PC0_HI: begin
          cfg_d.split_entry_pc[0][63:32] =
              merge_bytes(cfg_q.split_entry_pc[0][63:32], pwdata_q, pstrb_q);
        end
        ADDR_SPLIT_PC1_LO: begin
          cfg_d.split_entry_pc[1][31:0] =
              merge_bytes(cfg_q.split_entry_pc[1][31:0], pwdata_q, pstrb_q);
        end
        ADDR_SPLIT_PC1_HI: begin
          cfg_d.split_entry_pc[1][63:32] =
              merge_bytes(cfg_q.split_entry_pc[1][63:32], pwdata_q, pstrb_q);
        end
        ADDR_DIST_MIN: cfg_d.dist_min = dist_min_new;
        ADDR_DIST_MAX: cfg_d.dist_max = dist_max_new;
        ADDR_MARK1: cfg_d.mark1 = merge_bytes(cfg_q.mark1, pwdata_q, pstrb_q);
        ADDR_MARK2: cfg_d.mark2 = merge_bytes(cfg_q.mark2, pwdata_q, pstrb_q);
        ADDR_UTIL_MARKS: begin
          cfg_d.cb_util_mark = util_marks_new[UTIL_CB_LSB+:UTIL_CB_W];
          cfg_d.sb_util_mark = util_marks_new[UTIL_SB_LSB+:UTIL_SB_W];
        end
        ADDR_STORE_THRESH: cfg_d.store_thresh = store_thresh_new[5:0];
        ADDR_STORE_AGE: begin
          cfg_d.store_age_limit = store_age_new[CYCLE_LIMIT_W-1:0];
        end
        ADDR_RETRY_LIMIT: cfg_d.retry_limit = retry_limit_new[7:0];
        ADDR_CRC_WATCHDOG: begin
          cfg_d.crc_watchdog = crc_watchdog_new[CYCLE_LIMIT_W-1:0];
        end
        ADDR_ACK_TIMEOUT: begin
          cfg_d.ack_timeout = ack_timeout_new[CYCLE_LIMIT_W-1:0];
        end
        default: begin
          if (paddr_q[11:7] == DEV_PAGE) begin
            unique case (paddr_q[3:2])
              DEV_BASE_LO: begin
                cfg_d.dev_base[dev_index][31:0] =
                    merge_bytes(cfg_q.dev_base[dev_index][31:0], pwdata_q, pstrb_q);
              end
              DEV_BASE_HI: begin
                if (pstrb_q[0]) begin
                  cfg_d.dev_base[dev_index][PADDR_W-1:32] = pwdata_q[PADDR_W-33:0];
                end
                if (pstrb_q[3]) begin
                  cfg_d.dev_enable[dev_index] = pwdata_q[DEV_ENABLE_BIT];
                end
              end
              DEV_LIMIT_LO: begin
                cfg_d.dev_limit[dev_index][31:0] =
                    merge_bytes(cfg_q.dev_limit[dev_index][31:0], pwdata_q, pstrb_q);
              end
              DEV_LIMIT_HI: begin
                if (pstrb_q[0]) begin
                  cfg_d.dev_limit[dev_index][PADDR_W-1:32] = pwdata_q[PADDR_W-33:0];
                end
              end
            endcase
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Control pulses
  // ---------------------------------------------------------------------------

  logic ctrl_wr;

  assign ctrl_wr     = wr_en && (paddr_q == ADDR_CTRL);
  assign start_o     = ctrl_wr && ctrl_bits[CTRL_START];
  assign selftest_o  = ctrl_wr && ctrl_bits[CTRL_SELFTEST];
  assign err_clear_o = ctrl_wr && ctrl_bits[CTRL_ERR_CLR];
  assign cnt_clear_o = ctrl_wr && ctrl_bits[CTRL_CNT_CLR];
  assign bus_clear_o = ctrl_wr && ctrl_bits[CTRL_BUSERR_CLR];

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign prdata_o    = prdata_q;
  assign pready_o    = pready_q;
  assign pslverr_o   = pslverr_q;
  assign cfg_o       = cfg_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KUN_ASSUME(apb_enable_with_select, penable_i |-> psel_i, clk_i, rst_ni)
  `KUN_ASSUME(apb_access_after_setup, (psel_i && !penable_i) |=> (psel_i && penable_i), clk_i,
              rst_ni)
  `KUN_ASSUME(apb_access_held,
              (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i)), clk_i, rst_ni)

  `KUN_ASSERT(apb_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `KUN_ASSERT(apb_decode_after_setup, (psel_i && penable_i && !pready_o) |-> setup_q, clk_i, rst_ni)
  `KUN_ASSERT(apb_one_wait_state, (psel_i && penable_i && !pready_o) |=> pready_o, clk_i, rst_ni)
  `KUN_ASSERT(apb_ready_one_cycle, pready_o |=> !pready_o, clk_i, rst_ni)

  `KUN_ASSERT(cfg_mode_legal, cfg_q.mode_req != MODE_ILLEGAL, clk_i, rst_ni)
  `KUN_ASSERT(cfg_skew_legal, (cfg_q.skew != '0) && (cfg_q.skew <= SKEW_W'(MAX_SKEW)), clk_i,
              rst_ni)
  `KUN_ASSERT(cfg_dist_min_legal, cfg_q.dist_min != '0, clk_i, rst_ni)
  `KUN_ASSERT(cfg_retry_legal, cfg_q.retry_limit != '0, clk_i, rst_ni)
  `KUN_ASSERT(cfg_cb_mark_legal,
              (cfg_q.cb_util_mark != '0) && (cfg_q.cb_util_mark <= UTIL_CB_W'(NUM_SLOTS)), clk_i,
              rst_ni)
  `KUN_ASSERT(cfg_sb_mark_legal,
              (cfg_q.sb_util_mark != '0) && (cfg_q.sb_util_mark <= UTIL_SB_W'(SB_ENTRIES)), clk_i,
              rst_ni)
  `KUN_ASSERT(cfg_thresh_legal,
              (cfg_q.store_thresh != '0) && (cfg_q.store_thresh <= 6'(THRESH_MAX)), clk_i, rst_ni)

endmodule
