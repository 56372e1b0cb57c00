// =============================================================================
// kun_ecc_tb.sv
// Test harness for the library SEC-DED modules
// =============================================================================

module kun_ecc_tb
  import kun_pkg::*;
(
    input  logic [    ECC_DATA_W-1:0] enc72_data_i,
    output logic [    ECC_CODE_W-1:0] enc72_code_o,
    input  logic [    ECC_CODE_W-1:0] dec72_code_i,
    output logic [    ECC_DATA_W-1:0] dec72_data_o,
    output logic [    ECC_CODE_W-1:0] dec72_code_o,
    output logic                      dec72_single_o,
    output logic                      dec72_double_o,
    input  logic [SB_LANE_DATA_W-1:0] lane_enc_data_i,
    output logic [SB_LANE_CODE_W-1:0] lane_enc_code_o,
    input  logic [SB_LANE_CODE_W-1:0] lane_dec_code_i,
    output logic [SB_LANE_DATA_W-1:0] lane_dec_data_o,
    output logic [SB_LANE_CODE_W-1:0] lane_dec_code_o,
    output logic                      lane_dec_single_o,
    output logic                      lane_dec_double_o,
    input  logic [SB_ADDR_DATA_W-1:0] addr_enc_addr_i,
    output logic [SB_ADDR_CODE_W-1:0] addr_enc_code_o,
    input  logic [SB_ADDR_CODE_W-1:0] addr_dec_code_i,
    output logic [SB_ADDR_DATA_W-1:0] addr_dec_addr_o,
    output logic [SB_ADDR_CODE_W-1:0] addr_dec_code_o,
    output logic                      addr_dec_single_o,
    output logic                      addr_dec_double_o,
    input  logic [SB_ADDR_CODE_W-1:0] match_stored_i,
    input  logic [SB_ADDR_CODE_W-1:0] match_probe_i,
    output logic                      match_hit_o,
    output logic                      match_uncorrectable_o
);

  kun_secded72_enc u_enc72 (
      .data_i(enc72_data_i),
      .code_o(enc72_code_o)
  );

  kun_secded72_dec u_dec72 (
      .code_i      (dec72_code_i),
      .data_o      (dec72_data_o),
      .code_o      (dec72_code_o),
      .single_err_o(dec72_single_o),
      .double_err_o(dec72_double_o)
  );

  kun_sb_lane_enc u_lane_enc (
      .data_i(lane_enc_data_i),
      .code_o(lane_enc_code_o)
  );

  kun_sb_lane_dec u_lane_dec (
      .code_i      (lane_dec_code_i),
      .data_o      (lane_dec_data_o),
      .code_o      (lane_dec_code_o),
      .single_err_o(lane_dec_single_o),
      .double_err_o(lane_dec_double_o)
  );

  kun_sb_addr_enc u_addr_enc (
      .addr_i(addr_enc_addr_i),
      .code_o(addr_enc_code_o)
  );

  kun_sb_addr_dec u_addr_dec (
      .code_i      (addr_dec_code_i),
      .addr_o      (addr_dec_addr_o),
      .code_o      (addr_dec_code_o),
      .single_err_o(addr_dec_single_o),
      .double_err_o(addr_dec_double_o)
  );

  kun_sb_addr_match u_match (
      .stored_i       (match_stored_i),
      .probe_i        (match_probe_i),
      .hit_o          (match_hit_o),
      .uncorrectable_o(match_uncorrectable_o)
  );

endmodule
