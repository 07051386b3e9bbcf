// Checker for ptl_sched_putback
module ptl_sched_putback_chk
  import ptl_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned PTR_W = 5
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic      [        NUM_LINKS-1:0]            port_down,
    input logic                                         record_valid,
    input logic      [$clog2(NUM_LINKS)-1:0]            record_link,
    input logic      [        NUM_LINKS-1:0]            fetched_valid,
    input logic      [        NUM_LINKS-1:0]            report_valid,
    input port_evt_t [        NUM_LINKS-1:0]            report_evt,
    input logic      [        NUM_LINKS-1:0]            putting_back,
    input logic      [        NUM_LINKS-1:0][PTR_W-1:0] count,
    input logic      [        NUM_LINKS-1:0][PTR_W-1:0] rep_off,
    input logic      [        NUM_LINKS-1:0][PTR_W-1:0] fet_off,
    input logic                                         release_valid,
    input release_t                                     release_copy,
    input logic                                         release_ready,
    input logic                                         push_valid,
    input queue_t                                       push_queue,
    input qentry_t                                      push_entry,
    input logic                                         push_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Outputs hold until taken
  release_hold :
  assert property (release_valid && !release_ready |=> release_valid && $stable(release_copy))
  else $error("ptl_sched_putback_chk: release dropped or changed before it was taken");

  push_hold :
  assert property (push_valid && !push_ready |=> push_valid && $stable(
      push_queue
  ) && $stable(
      push_entry
  ))
  else $error("ptl_sched_putback_chk: put-back push dropped or changed before it was taken");

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    // Every report and read-out end belongs to a recorded copy
    report_of_record :
    assert property (report_valid[l] && !port_down[l]
                     && (report_evt[l].kind inside {EVT_DONE, EVT_PUTBACK})
                     |-> (rep_off[l] != count[l]))
    else $error("ptl_sched_putback_chk: link %0d report with no copy outstanding", l);

    no_done_after_putback :
    assert property (report_valid[l] && !port_down[l] && putting_back[l]
                     |-> (report_evt[l].kind != EVT_DONE))
    else $error("ptl_sched_putback_chk: link %0d reported a copy done after a put-back", l);

    fetch_of_record :
    assert property (fetched_valid[l] |-> (fet_off[l] != count[l]))
    else $error("ptl_sched_putback_chk: link %0d read-out end with no copy outstanding", l);

    record_room :
    assert property (record_valid && (record_link == l) |-> (32'(count[l]) < DEPTH))
    else $error("ptl_sched_putback_chk: link %0d copy recorded into a full store", l);
  end

endmodule

bind ptl_sched_putback ptl_sched_putback_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) putback_chk (.*);
