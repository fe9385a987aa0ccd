[tasks]
prove_two_1_3 prove w13
prove_three_1_3_8 prove w138
prove_three_8_8_1 prove w881
cover_two_1_3 cover w13
cover_two_3_1 cover w31

[options]
prove: mode prove
prove: depth 6
prove: timeout 900
cover: mode cover
cover: depth 30
cover: timeout 1200
multiclock off

[engines]
smtbmc bitwuzla

[script]
w13: read_slang -DFV_TWO_FUNC -DFV_WEIGHTS=12'h131 -DFV_REACH=13 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
w31: read_slang -DFV_TWO_FUNC -DFV_WEIGHTS=12'h113 -DFV_REACH=-10 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
w138: read_slang -DFV_WEIGHTS=12'h831 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
w881: read_slang -DFV_WEIGHTS=12'h188 --top fv_arb_share bnv_pkg.sv bnv_arb_pkg.sv bnv_arb_fn.sv fv_arb_share.sv
prep -top fv_arb_share

[files]
../../rtl/bnv_pkg.sv
../../rtl/bnv_arb_pkg.sv
../../rtl/bnv_arb_fn.sv
fv_arb_share.sv
