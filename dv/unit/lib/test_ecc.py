# =============================================================================
# test_ecc.py
# Runs the SEC-DED tests on Verilator
# =============================================================================

from lib_runner import ECC_PKG, PKG, build_and_check

SOURCES = [
    PKG,
    ECC_PKG,
    "rtl/lib/kun_secded72_enc.sv",
    "rtl/lib/kun_secded72_dec.sv",
    "rtl/lib/kun_sb_lane_enc.sv",
    "rtl/lib/kun_sb_lane_dec.sv",
    "rtl/lib/kun_sb_addr_enc.sv",
    "rtl/lib/kun_sb_addr_dec.sv",
    "rtl/lib/kun_sb_addr_match.sv",
    "dv/unit/lib/kun_ecc_tb.sv",
]


def test_ecc():
    build_and_check("ecc", "kun_ecc_tb", SOURCES, "tb_ecc")
