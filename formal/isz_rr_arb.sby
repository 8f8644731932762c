[tasks]
n1
n3
n4
n5

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
n1: read_slang -D FORMAL --top isz_rr_arb -G N=1 isz_rr_arb.sv isz_rr_arb_props.sv
n3: read_slang -D FORMAL --top isz_rr_arb -G N=3 isz_rr_arb.sv isz_rr_arb_props.sv
n4: read_slang -D FORMAL --top isz_rr_arb -G N=4 isz_rr_arb.sv isz_rr_arb_props.sv
n5: read_slang -D FORMAL --top isz_rr_arb -G N=5 isz_rr_arb.sv isz_rr_arb_props.sv
prep -top isz_rr_arb

[files]
../rtl/common/isz_rr_arb.sv
isz_rr_arb_props.sv
