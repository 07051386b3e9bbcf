-F ../../../rtl/common/common.f
-F ../../../rtl/core/ingress.f
tb_parser.sv
