-F ../../../rtl/common/common.f
-F ../../../rtl/core/ingress.f
../../checkers/ptl_fdb_chk.sv
tb_fdb.sv
