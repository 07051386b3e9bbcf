ptl_gate_pkg.sv
ptl_gate_phase.sv
ptl_gate_window.sv
ptl_gate_walk.sv
ptl_gate_port.sv
ptl_gate_track.sv
ptl_cbs.sv
ptl_gate.sv
