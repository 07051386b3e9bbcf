// Checker for ptl_psfp
module ptl_psfp_chk
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
#(
    parameter int unsigned WB_DEPTH = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input reg_req_t                              reg_req,
    input reg_rsp_t                              reg_rsp,
    input logic                                  ingress_psfp_commit_valid,
    input commit_t                               ingress_psfp_commit,
    input logic                                  psfp_ingress_commit_ready,
    input logic                                  psfp_frer_commit_valid,
    input commit_t                               psfp_frer_commit,
    input stream_side_t                          psfp_frer_side,
    input logic                                  frer_psfp_commit_ready,
    input logic                                  psfp_count_valid,
    input psfp_count_t                           psfp_count,
    input logic                                  count_psfp_ready,
    input logic                                  psfp_init_done,
    input logic                                  meter_read,
    input logic                                  meter_hazard,
    input logic                                  meter_window_go,
    input logic                                  meter_busy,
    input logic         [$clog2(WB_DEPTH+1)-1:0] wb_count,
    input logic                                  out_full,
    input logic         [                   6:0] move
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  commit_hold :
  assert property (psfp_frer_commit_valid && !frer_psfp_commit_ready |=>
                   psfp_frer_commit_valid && $stable(
      psfp_frer_commit
  ) && $stable(
      psfp_frer_side
  ))
  else $error("ptl_psfp_chk: frame changed before FRER took it");

  count_hold :
  assert property (psfp_count_valid && !count_psfp_ready |=> psfp_count_valid && $stable(
      psfp_count
  ))
  else $error("ptl_psfp_chk: counter record changed before it was taken");

  input_hold :
  assert property (ingress_psfp_commit_valid && !psfp_ingress_commit_ready |=>
                   ingress_psfp_commit_valid && $stable(
      ingress_psfp_commit
  ))
  else $error("ptl_psfp_chk: commit changed before it was taken");

  no_frame_in_init :
  assert property (!psfp_init_done |-> !psfp_ingress_commit_ready)
  else $error("ptl_psfp_chk: frame taken during the init sweep");

  init_stays :
  assert property (psfp_init_done |=> psfp_init_done)
  else $error("ptl_psfp_chk: init done fell without a reset");

  // Register bus
  reg_ack :
  assert property (reg_req.valid |=> reg_rsp.ack)
  else $error("ptl_psfp_chk: register access not answered in one cycle");

  reg_ack_only :
  assert property (!reg_req.valid |=> !reg_rsp.ack)
  else $error("ptl_psfp_chk: answer without an access");

  // Meter table ordering
  meter_read_clear :
  assert property (meter_read |-> !meter_hazard)
  else $error("ptl_psfp_chk: meter read while an older frame of the meter computes");

  meter_window_alone :
  assert property (meter_window_go |-> !meter_busy && (wb_count == 0) && !meter_read)
  else $error("ptl_psfp_chk: meter window access with frame updates in flight");

  out_room :
  assert property (move[6] |-> !out_full)
  else $error("ptl_psfp_chk: output queue full with a frame arriving");

  write_buffer_bound :
  assert property (32'(wb_count) <= WB_DEPTH)
  else $error("ptl_psfp_chk: meter write buffer overflow");

endmodule

bind ptl_psfp ptl_psfp_chk #(.WB_DEPTH(WB_DEPTH)) psfp_chk (.*);
