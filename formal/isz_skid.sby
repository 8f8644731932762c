[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top isz_skid isz_skid.sv isz_skid_props.sv
prep -top isz_skid

[files]
../rtl/common/isz_skid.sv
isz_skid_props.sv
