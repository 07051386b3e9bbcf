// Checker for ptl_admit
module ptl_admit_chk
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         bufmgr_admit_desc_valid,
    input logic         admit_bufmgr_desc_pop,
    input logic         admit_bufmgr_descwr_valid,
    input desc_idx_t    admit_bufmgr_descwr_idx,
    input desc_t        admit_bufmgr_descwr,
    input logic         bufmgr_admit_descwr_ready,
    input logic         admit_bufmgr_ref_valid,
    input ref_set_t     admit_bufmgr_ref,
    input logic         bufmgr_admit_ref_ready,
    input logic         admit_eqm_enq_valid,
    input enq_t         admit_eqm_enq,
    input logic         eqm_admit_enq_ready,
    input logic         admit_fdb_learn_valid,
    input learn_t       admit_fdb_learn,
    input logic         fdb_admit_learn_ready,
    input logic         frer_admit_commit_valid,
    input commit_t      frer_admit_commit,
    input stream_side_t frer_admit_side,
    input logic         admit_frer_commit_ready,
    input logic         admit_frer_done_valid,
    input logic         admit_frer_done_admitted
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every output holds its transfer until it is taken
  descwr_hold :
  assert property (admit_bufmgr_descwr_valid && !bufmgr_admit_descwr_ready |=>
                   admit_bufmgr_descwr_valid && $stable(
      admit_bufmgr_descwr_idx
  ) && $stable(
      admit_bufmgr_descwr
  ))
  else $error("ptl_admit_chk: descriptor write changed before it was taken");

  ref_hold :
  assert property (admit_bufmgr_ref_valid && !bufmgr_admit_ref_ready |=>
                   admit_bufmgr_ref_valid && $stable(
      admit_bufmgr_ref
  ))
  else $error("ptl_admit_chk: reference count changed before it was taken");

  enq_hold :
  assert property (admit_eqm_enq_valid && !eqm_admit_enq_ready |=> admit_eqm_enq_valid && $stable(
      admit_eqm_enq
  ))
  else $error("ptl_admit_chk: enqueue changed before it was taken");

  learn_hold :
  assert property (admit_fdb_learn_valid && !fdb_admit_learn_ready |=>
                   admit_fdb_learn_valid && $stable(
      admit_fdb_learn
  ))
  else $error("ptl_admit_chk: learn request changed before it was taken");

  // Input side, as FRER must drive it
  commit_hold :
  assert property (frer_admit_commit_valid && !admit_frer_commit_ready |=>
                   frer_admit_commit_valid && $stable(
      frer_admit_commit
  ) && $stable(
      frer_admit_side
  ))
  else $error("ptl_admit_chk: commit changed before it was taken");

  // One admission report per frame taken, never ahead of it
  int unsigned frames_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_open <= 0;
    end else begin
      frames_open <= frames_open + 32'(frer_admit_commit_valid && admit_frer_commit_ready)
                     - 32'(admit_frer_done_valid);
    end
  end

  done_after_commit :
  assert property (admit_frer_done_valid |-> frames_open != 0)
  else $error("ptl_admit_chk: admission report without a frame");

  done_flag :
  assert property (admit_frer_done_admitted |-> admit_frer_done_valid)
  else $error("ptl_admit_chk: admitted flag outside a report");

  frames_bounded :
  assert property (frames_open <= 2)
  else $error("ptl_admit_chk: %0d frames without a report", frames_open);

  // Descriptors and counts
  pop_of_valid :
  assert property (admit_bufmgr_desc_pop |-> bufmgr_admit_desc_valid)
  else $error("ptl_admit_chk: free descriptor taken while none was offered");

  ref_in_range :
  assert property (admit_bufmgr_ref_valid |-> (32'(admit_bufmgr_ref.count) < NUM_PORTS))
  else $error("ptl_admit_chk: reference count %0d over the port count", admit_bufmgr_ref.count);

  enq_in_range :
  assert property (admit_eqm_enq_valid |-> (admit_eqm_enq.qid < queue_t'(NUM_QUEUES)))
  else $error("ptl_admit_chk: enqueue to queue %0d out of range", admit_eqm_enq.qid);

endmodule

bind ptl_admit ptl_admit_chk admit_chk (.*);
