// Checker for ptl_link_loss
module ptl_link_loss_chk
  import ptl_pkg::*;
#(
    parameter int unsigned NUM    = NUM_LINKS,
    parameter int unsigned HELD_W = 16,
    parameter int unsigned KEPT_W = 6
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic      [  NUM-1:0]                  port_down,
    input logic      [  NUM-1:0]                  down_q,
    input logic      [  NUM-1:0]                  down_edge,
    input logic      [  NUM-1:0]                  flush_q,
    input logic      [  NUM-1:0]                  report_valid,
    input port_evt_t [  NUM-1:0]                  report_evt,
    input logic      [2*NUM-1:0]                  egress_handed,
    input logic      [2*NUM-1:0]                  egress_poisoned,
    input logic      [  NUM-1:0][     HELD_W-1:0] held,
    input logic      [  NUM-1:0][     KEPT_W-1:0] kept,
    input logic      [  NUM-1:0][     HELD_W-1:0] waiting,
    input logic      [  NUM-1:0][(2**KEPT_W)-1:0] poison_flags,
    input logic                                   loss_stats_count_valid,
    input logic      [     15:0]                  loss_stats_count_index,
    input logic      [     15:0]                  loss_stats_count_amount,
    input logic                                   loss_stats_count_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Counts go only to the port-down and poison counters of the ports, and
  // never empty
  count_target :
  assert property (loss_stats_count_valid |->
                   ((loss_stats_count_index[5:0] == 6'(STATS_DROP_BASE + 32'(DROP_PORT_DOWN)))
                      || (loss_stats_count_index[5:0] == 6'(STATS_DROP_BASE + 32'(DROP_POISON))))
                   && (32'(loss_stats_count_index[15:6]) < NUM)
                   && (loss_stats_count_amount != '0))
  else
    $error(
        "ptl_link_loss_chk: count %0d of %0d to a wrong counter",
        loss_stats_count_amount,
        loss_stats_count_index
    );

  // A count waits unchanged until the statistics take it
  count_held :
  assert property (loss_stats_count_valid && !loss_stats_count_ready |=> loss_stats_count_valid
                   && $stable(
      loss_stats_count_index
  ) && $stable(
      loss_stats_count_amount
  ))
  else $error("ptl_link_loss_chk: count dropped or changed before it was taken");

  for (genvar l = 0; l < NUM; l++) begin : g_port
    // A copy enters the crossing only while it is up
    handed_while_up :
    assert property (egress_handed[2*l] || egress_handed[2*l+1] |-> !down_q[l])
    else $error("ptl_link_loss_chk: port %0d copy handed to a crossing in reset", l);

    // Nothing stays handed across the reset edge
    cleared_at_reset :
    assert property (down_edge[l] |=> (held[l] == '0) && (kept[l] == '0) && flush_q[l])
    else $error("ptl_link_loss_chk: port %0d handed count kept across a reset", l);

    // A report or a poisoned end belongs to a handed copy
    report_of_handed :
    assert property (report_valid[l] && !port_down[l]
                     && (report_evt[l].kind inside {EVT_DONE, EVT_PUTBACK})
                     |-> (kept[l] != '0) || egress_handed[2*l+1])
    else $error("ptl_link_loss_chk: port %0d report with no copy handed", l);

    poisoned_of_handed :
    assert property (egress_poisoned[2*l] || egress_poisoned[2*l+1] |->
                     (held[l] != '0) || egress_handed[2*l] || egress_handed[2*l+1])
    else $error("ptl_link_loss_chk: port %0d poisoned end with no copy handed", l);

    // Poison flags belong to handed copies not yet reported
    flags_of_kept :
    assert property ((poison_flags[l] >> kept[l]) == '0)
    else $error("ptl_link_loss_chk: port %0d poison flag past its unreported copies", l);

    // The counts are sized for the copies a link can hold
    no_saturation :
    assert property ((held[l] != '1) && (waiting[l] != '1) && (kept[l] != '1))
    else $error("ptl_link_loss_chk: port %0d count at its limit", l);
  end

endmodule

bind ptl_link_loss ptl_link_loss_chk #(
    .NUM   (NUM),
    .HELD_W(HELD_W),
    .KEPT_W(KEPT_W)
) link_loss_chk (.*);
