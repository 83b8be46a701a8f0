# =============================================================================
# pc.sby : product-code proofs at full flit size
# =============================================================================

[tasks]
enc
dec
enc_cover
dec_cover

[options]
enc: mode bmc
enc: depth 4
dec: mode bmc
dec: depth 5
enc_cover: mode cover
enc_cover: depth 4
dec_cover: mode cover
dec_cover: depth 5

[engines]
enc: abc bmc3
dec: abc bmc3
enc_cover: smtbmc yices
dec_cover: smtbmc yices

[script]
enc: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_lane_pkg.sv thc_lane_enc.sv thc_pc_enc_check.sv thc_pc_enc_formal.sv --top thc_pc_enc_formal
enc_cover: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_lane_pkg.sv thc_lane_enc.sv thc_pc_enc_check.sv thc_pc_enc_formal.sv --top thc_pc_enc_formal
dec: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_lane_pkg.sv thc_lane_dec.sv thc_pc_dec_check.sv thc_pc_dec_formal.sv --top thc_pc_dec_formal
dec_cover: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_lane_pkg.sv thc_lane_dec.sv thc_pc_dec_check.sv thc_pc_dec_formal.sv --top thc_pc_dec_formal
prep
async2sync

[files]
common/thc_assert.svh ../../rtl/common/thc_assert.svh
../../rtl/common/thc_pkg.sv
../../rtl/link/thc_lane_pkg.sv
../../rtl/link/thc_lane_enc.sv
../../rtl/link/thc_lane_dec.sv
thc_pc_enc_check.sv
thc_pc_dec_check.sv
thc_pc_enc_formal.sv
thc_pc_dec_formal.sv
