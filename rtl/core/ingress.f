ptl_ingress_pick.sv
ptl_ingress_ctx.sv
ptl_ingress.sv
ptl_parser.sv
ptl_fdb_pkg.sv
ptl_fdb_hash.sv
ptl_fdb_engine.sv
ptl_fdb_window.sv
ptl_fdb.sv
