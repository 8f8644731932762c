[tasks]
depth4
depth5

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -D FORMAL --top isz_freelist -G DEPTH=4 -G IDX_W=2 isz_freelist.sv isz_fifo.sv isz_ram_1r1w.sv isz_freelist_props.sv isz_fifo_props.sv
depth5: read_slang -D FORMAL --top isz_freelist -G DEPTH=5 -G IDX_W=3 isz_freelist.sv isz_fifo.sv isz_ram_1r1w.sv isz_freelist_props.sv isz_fifo_props.sv
prep -top isz_freelist

[files]
../rtl/common/isz_freelist.sv
../rtl/common/isz_fifo.sv
../rtl/common/isz_ram_1r1w.sv
isz_freelist_props.sv
isz_fifo_props.sv
