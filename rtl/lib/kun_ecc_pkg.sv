// =============================================================================
// kun_ecc_pkg.sv
// Hsiao SEC-DED check matrices and check-bit functions
// =============================================================================

package kun_ecc_pkg;

  import kun_pkg::*;

  // ---------------------------------------------------------------------------
  // Check matrix columns
  // ---------------------------------------------------------------------------

  // Entry i is the column of data bit i, with check bit k in bit k. Check bit k
  // itself has the unit column. Columns are the weight-3 vectors in ascending
  // order, then the weight-5 vectors listed at the top of each table.

  // (72,64): the 56 weight-3 columns, then 8'h1F rotated left by 0 to 7
  localparam logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] SECDED72_COL = '{
      8'h8F,
      8'hC7,
      8'hE3,
      8'hF1,
      8'hF8,
      8'h7C,
      8'h3E,
      8'h1F,  // 63 to 56
      8'hE0,
      8'hD0,
      8'hC8,
      8'hC4,
      8'hC2,
      8'hC1,
      8'hB0,
      8'hA8,  // 55 to 48
      8'hA4,
      8'hA2,
      8'hA1,
      8'h98,
      8'h94,
      8'h92,
      8'h91,
      8'h8C,  // 47 to 40
      8'h8A,
      8'h89,
      8'h86,
      8'h85,
      8'h83,
      8'h70,
      8'h68,
      8'h64,  // 39 to 32
      8'h62,
      8'h61,
      8'h58,
      8'h54,
      8'h52,
      8'h51,
      8'h4C,
      8'h4A,  // 31 to 24
      8'h49,
      8'h46,
      8'h45,
      8'h43,
      8'h38,
      8'h34,
      8'h32,
      8'h31,  // 23 to 16
      8'h2C,
      8'h2A,
      8'h29,
      8'h26,
      8'h25,
      8'h23,
      8'h1C,
      8'h1A,  // 15 to  8
      8'h19,
      8'h16,
      8'h15,
      8'h13,
      8'h0E,
      8'h0D,
      8'h0B,
      8'h07  //  7 to  0
  };

  // (13,8): the first eight weight-3 columns
  localparam logic [SB_LANE_DATA_W-1:0][SB_LANE_CHECK_W-1:0] SB_LANE_COL = '{
      5'h19,
      5'h16,
      5'h15,
      5'h13,
      5'h0E,
      5'h0D,
      5'h0B,
      5'h07  //  7 to  0
  };

  // (44,37): the 35 weight-3 columns, then 7'h1F and 7'h7C
  localparam logic [SB_ADDR_DATA_W-1:0][SB_ADDR_CHECK_W-1:0] SB_ADDR_COL = '{
      7'h7C,
      7'h1F,
      7'h70,
      7'h68,
      7'h64,
      7'h62,
      7'h61,
      7'h58,  // 36 to 29
      7'h54,
      7'h52,
      7'h51,
      7'h4C,
      7'h4A,
      7'h49,
      7'h46,
      7'h45,  // 28 to 21
      7'h43,
      7'h38,
      7'h34,
      7'h32,
      7'h31,
      7'h2C,
      7'h2A,
      7'h29,  // 20 to 13
      7'h26,
      7'h25,
      7'h23,
      7'h1C,
      7'h1A,
      7'h19,
      7'h16,
      7'h15,  // 12 to  5
      7'h13,
      7'h0E,
      7'h0D,
      7'h0B,
      7'h07  //  4 to  0
  };

  // ---------------------------------------------------------------------------
  // Check bits
  // ---------------------------------------------------------------------------

  function automatic logic [ECC_CHECK_W-1:0] secded72_check(input logic [ECC_DATA_W-1:0] data);
    logic [ECC_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < ECC_DATA_W; i++) begin
      check ^= SECDED72_COL[i] & {ECC_CHECK_W{data[i]}};
    end
    return check;
  endfunction

  function automatic logic [SB_LANE_CHECK_W-1:0] sb_lane_check(
      input logic [SB_LANE_DATA_W-1:0] data);
    logic [SB_LANE_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < SB_LANE_DATA_W; i++) begin
      check ^= SB_LANE_COL[i] & {SB_LANE_CHECK_W{data[i]}};
    end
    return check;
  endfunction

  function automatic logic [SB_ADDR_CHECK_W-1:0] sb_addr_check(
      input logic [SB_ADDR_DATA_W-1:0] data);
    logic [SB_ADDR_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < SB_ADDR_DATA_W; i++) begin
      check ^= SB_ADDR_COL[i] & {SB_ADDR_CHECK_W{data[i]}};
    end
    return check;
  endfunction

  // ---------------------------------------------------------------------------
  // Table checks
  // ---------------------------------------------------------------------------

  // Every data column must have odd weight of at least three and appear once,
  // or a single error would alias another one or a check bit.

  function automatic bit secded72_table_ok();
    int weight;
    for (int i = 0; i < ECC_DATA_W; i++) begin
      weight = $countones(SECDED72_COL[i]);
      if (weight < 3 || weight % 2 == 0) return 1'b0;
      for (int j = 0; j < i; j++) begin
        if (SECDED72_COL[i] == SECDED72_COL[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit sb_lane_table_ok();
    int weight;
    for (int i = 0; i < SB_LANE_DATA_W; i++) begin
      weight = $countones(SB_LANE_COL[i]);
      if (weight < 3 || weight % 2 == 0) return 1'b0;
      for (int j = 0; j < i; j++) begin
        if (SB_LANE_COL[i] == SB_LANE_COL[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit sb_addr_table_ok();
    int weight;
    for (int i = 0; i < SB_ADDR_DATA_W; i++) begin
      weight = $countones(SB_ADDR_COL[i]);
      if (weight < 3 || weight % 2 == 0) return 1'b0;
      for (int j = 0; j < i; j++) begin
        if (SB_ADDR_COL[i] == SB_ADDR_COL[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage
