-F ../../../rtl/common.f
tb_common_lint.sv
