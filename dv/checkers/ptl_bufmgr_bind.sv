// Buffer manager checker
bind ptl_bufmgr ptl_bufmgr_chk #(
    .NUM_CELLS(NUM_CELLS),
    .NUM_DESC (NUM_DESC)
) u_chk (.*);
