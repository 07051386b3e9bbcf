-F ../../../rtl/common/common.f
../../../rtl/core/ptl_eqm_tag.sv
../../../rtl/core/ptl_eqm.sv
-F ../../../rtl/core/gate.f
../../../rtl/core/ptl_sched_putback.sv
../../../rtl/core/ptl_sched_window.sv
../../../rtl/core/ptl_sched_backlog.sv
../../../rtl/core/ptl_sched_late.sv
../../../rtl/core/ptl_sched.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_eqm_chk.sv
../../checkers/ptl_eqm_tag_chk.sv
../../checkers/ptl_sched_chk.sv
../../checkers/ptl_sched_putback_chk.sv
../../checkers/ptl_gate_chk.sv
../../checkers/ptl_gate_walk_chk.sv
tb_sched.sv
