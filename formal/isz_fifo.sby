[tasks]
depth1
depth3
depth4

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
depth1: read_slang -D FORMAL --top isz_fifo -G DEPTH=1 isz_fifo.sv isz_fifo_props.sv
depth3: read_slang -D FORMAL --top isz_fifo -G DEPTH=3 isz_fifo.sv isz_fifo_props.sv
depth4: read_slang -D FORMAL --top isz_fifo -G DEPTH=4 isz_fifo.sv isz_fifo_props.sv
prep -top isz_fifo

[files]
../rtl/common/isz_fifo.sv
isz_fifo_props.sv
