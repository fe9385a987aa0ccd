[tasks]
bmc_two_1_3 bmc two w13
bmc_three_1_3_8 bmc three w138
bmc_three_8_8_1 bmc three w881
cover_three_1_3_8 cover three w138

[options]
bmc: mode bmc
bmc: timeout 900
bmc_two_1_3: depth 24
bmc_three_1_3_8: depth 16
bmc_three_8_8_1: depth 16
cover: mode cover
cover: timeout 1800
cover: depth 40
multiclock off

[engines]
bmc_two_1_3: smtbmc bitwuzla
bmc_three_1_3_8: abc bmc3
bmc_three_8_8_1: abc bmc3
cover: smtbmc bitwuzla

[script]
w13: read_slang -DFV_TWO_FUNC -DFV_WEIGHTS=12'h131 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
w138: read_slang -DFV_WEIGHTS=12'h831 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
w881: read_slang -DFV_WEIGHTS=12'h188 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
prep -top fv_arb_share

[files]
../../rtl/bnv_pkg.sv
../../rtl/bnv_arb_pkg.sv
../../rtl/bnv_arb_fn.sv
fv_arb_share.sv
