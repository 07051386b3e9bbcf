+define+PTL_PDK_MACROS
-F ../../../rtl/common/common.f
-F ../../../syn/models/models.f
tb_ram_shape.sv
tb_ram_macro.sv
