ptl_admit.sv
ptl_thresholds.sv
ptl_eqm.sv
ptl_sched_putback.sv
ptl_sched_window.sv
ptl_sched_backlog.sv
ptl_sched_late.sv
ptl_sched.sv
ptl_egress_reader.sv
ptl_egress.sv
