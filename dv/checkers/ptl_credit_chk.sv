// Checker for ptl_credit: credit conservation and the link event handshake
module ptl_credit_chk
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             sched_eqm_deq_valid,
    input queue_t                           sched_eqm_deq_queue,
    input logic                             eqm_sched_deq_ready,
    input len_t      [NUM_QUEUES-1:0]       eqm_sched_head_len,
    input logic      [NUM_QUEUES-1:0]       credit_sched_eligible,
    input credit_t   [ NUM_PAIRS-1:0]       tx_granted,
    input credit_t   [ NUM_PAIRS-1:0]       tx_consumed,
    input credit_t   [ NUM_PAIRS-1:0]       cfg_space,
    input logic      [ NUM_LINKS-1:0]       link_restart,
    input logic      [ NUM_LINKS-1:0]       events_credit_link_up,
    input logic      [ NUM_LINKS-1:0]       credit_xing_evt_valid,
    input port_evt_t [ NUM_LINKS-1:0]       credit_xing_evt,
    input logic      [ NUM_LINKS-1:0]       xing_credit_evt_ready,
    input logic                             credit_stats_count_valid,
    input logic      [          15:0]       credit_stats_count_index,
    input logic      [          15:0]       credit_stats_count_amount,
    input logic                             stats_credit_count_ready,
    input logic      [ NUM_LINKS-1:0][15:0] count_pending
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int hand_of(input int unsigned k);
    return int'(signed'(16'(tx_granted[k] - tx_consumed[k])));
  endfunction

  // Nothing is dequeued for a link without credit for all of its cells
  logic  deq_link;
  pair_t deq_pair;
  int    deq_cells;
  int    deq_hand;

  always_comb begin
    deq_link  = sched_eqm_deq_valid && eqm_sched_deq_ready
                && (sched_eqm_deq_queue[QUEUE_W-1:CLASS_W] < port_t'(NUM_LINKS));
    deq_pair = pair_t'(sched_eqm_deq_queue);
    deq_cells = (int'(eqm_sched_head_len[deq_pair]) + CELL_BYTES - 1) / CELL_BYTES;
    deq_hand = hand_of(deq_pair);
  end

  deq_covered :
  assert property (deq_link |-> (deq_hand >= deq_cells))
  else
    $error(
        "ptl_credit_chk: link queue %0d dequeued with %0d cells in hand for %0d",
        sched_eqm_deq_queue,
        deq_hand,
        deq_cells
    );

  deq_eligible :
  assert property (deq_link |-> credit_sched_eligible[sched_eqm_deq_queue])
  else $error("ptl_credit_chk: link queue %0d dequeued while not eligible", sched_eqm_deq_queue);

  // Consumed never passes granted, and the credit in hand never exceeds the
  // receive space after any grant, sync, clamp or give-back. A space written
  // below the credit in hand is exempt until the credit comes down to it.
  for (genvar k = 0; k < NUM_PAIRS; k++) begin : g_pair
    logic space_lowered;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        space_lowered <= 1'b0;
      end else if (hand_of(k) > int'(cfg_space[k])) begin
        space_lowered <= space_lowered || (cfg_space[k] < $past(cfg_space[k]));
      end else begin
        space_lowered <= 1'b0;
      end
    end

    hand_in_range :
    assert property (hand_of(k) >= 0)
    else $error("ptl_credit_chk: pair %0d consumed %0d cells past its grant", k, -hand_of(k));

    hand_within_space :
    assert property (!space_lowered && $stable(cfg_space[k]) |-> hand_of(k) <= int'(cfg_space[k]))
    else
      $error(
          "ptl_credit_chk: pair %0d holds %0d cells of credit, receive space %0d",
          k,
          hand_of(
              k
          ),
          cfg_space[k]
      );
  end

  // Events toward the links
  // An event still waiting when its link restarts belongs to the old count
  // and is left out.
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] sent_total;
  logic [NUM_LINKS-1:0]                                stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_total <= '0;
      stale      <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (link_restart[l]) begin
          stale[l] <= credit_xing_evt_valid[l] && !xing_credit_evt_ready[l];
        end else if (credit_xing_evt_valid[l] && xing_credit_evt_ready[l]) begin
          stale[l] <= 1'b0;
        end
        if (link_restart[l]) begin
          sent_total[l] <= '0;
        end else if (credit_xing_evt_valid[l] && xing_credit_evt_ready[l] && !stale[l]
                     && (credit_xing_evt[l].kind == EVT_CREDIT_GRANT)) begin
          sent_total[l][credit_xing_evt[l].tclass] <= sent_total[l][credit_xing_evt[l].tclass]
              + credit_xing_evt[l].value[CREDIT_W-1:0];
        end
      end
    end
  end

  // Clamp counts wait unchanged until the statistics take them
  count_held :
  assert property (credit_stats_count_valid && !stats_credit_count_ready |=>
                   credit_stats_count_valid && $stable(
      credit_stats_count_index
  ) && $stable(
      credit_stats_count_amount
  ))
  else $error("ptl_credit_chk: clamp count dropped or changed before it was taken");

  count_target :
  assert property (credit_stats_count_valid |-> (credit_stats_count_amount != '0)
                   && (credit_stats_count_index[5:0] == 6'(STATS_CREDIT_CLAMPS))
                   && (32'(credit_stats_count_index[15:6]) < NUM_LINKS))
  else
    $error(
        "ptl_credit_chk: clamp count %0d to counter %0d",
        credit_stats_count_amount,
        credit_stats_count_index
    );

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    // A clamp count never reaches the value where it would stop counting
    count_room :
    assert property (count_pending[l] != '1)
    else $error("ptl_credit_chk: clamp count of link %0d at its limit", l);

    evt_held :
    assert property (credit_xing_evt_valid[l] && !xing_credit_evt_ready[l] |=>
                     credit_xing_evt_valid[l] && $stable(
        credit_xing_evt[l]
    ))
    else $error("ptl_credit_chk: event to link %0d dropped or changed before it was taken", l);

    evt_kind :
    assert property (credit_xing_evt_valid[l] |->
                     credit_xing_evt[l].kind inside {EVT_CREDIT_GRANT, EVT_CREDIT_SYNC, EVT_RESYNC})
    else $error("ptl_credit_chk: event of kind %0d to link %0d", credit_xing_evt[l].kind, l);

    // Only the restart marker may go to a link that is down
    evt_only_up :
    assert property (credit_xing_evt_valid[l] && (credit_xing_evt[l].kind != EVT_RESYNC) && (!$past(
        credit_xing_evt_valid[l]
    ) || $past(
        xing_credit_evt_ready[l]
    )) |-> $past(
        events_credit_link_up[l]
    ))
    else $error("ptl_credit_chk: event loaded for link %0d while it was down", l);

    // Every restart is answered by one marker before any grant or sync
    logic marker_owed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marker_owed <= 1'b0;
      end else if (link_restart[l]) begin
        marker_owed <= 1'b1;
      end else if (credit_xing_evt_valid[l] && xing_credit_evt_ready[l]
                   && (credit_xing_evt[l].kind == EVT_RESYNC)) begin
        marker_owed <= 1'b0;
      end
    end

    marker_first :
    assert property (credit_xing_evt_valid[l] && marker_owed && !stale[l] |->
                     credit_xing_evt[l].kind == EVT_RESYNC)
    else $error("ptl_credit_chk: link %0d got a credit event before its restart marker", l);

    // A grant carries the new total and a sync the total of the grants sent
    grant_total :
    assert property (credit_xing_evt_valid[l] && (credit_xing_evt[l].kind == EVT_CREDIT_GRANT)
                     && !link_restart[l] && !stale[l] |->
                     credit_xing_evt[l].value[31:16] == CREDIT_W'(
        sent_total[l][credit_xing_evt[l].tclass] + credit_xing_evt[l].value[CREDIT_W-1:0]))
    else $error("ptl_credit_chk: grant to link %0d carries a total that does not add up", l);

    sync_total :
    assert property (credit_xing_evt_valid[l] && (credit_xing_evt[l].kind == EVT_CREDIT_SYNC)
                     && !link_restart[l] && !stale[l] |->
                     credit_xing_evt[l].value[CREDIT_W-1:0] ==
                     sent_total[l][credit_xing_evt[l].tclass])
    else $error("ptl_credit_chk: sync to link %0d does not match the grants sent", l);
  end

endmodule

bind ptl_credit ptl_credit_chk credit_chk (.*);

// Checker for the grant decisions of ptl_credit_grant: grants within the
// unpromised pools at the exact fan-out, promises within their cells at the
// largest fan-out, and commitments past the cell limit only after a write
module ptl_credit_grant_chk
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 decide,
    input logic                                                 room_hold_s1,
    input logic                                                 room_desc_limit_s1,
    input fanout_t                                              room_fanout_s1,
    input logic          [      WINDOW_W-1:0]                   decide_cells,
    input logic signed   [     CELL_W + 8:0]                    grant_pool,
    input logic signed   [     DESC_W + 8:0]                    desc_pool,
    input credit_t       [     NUM_PAIRS-1:0]                   promise_cells,
    input promise_desc_t [     NUM_PAIRS-1:0]                   promise_desc,
    input logic          [     NUM_LINKS-1:0][NUM_CLASSES-1:0] cfg_hold,
    input fanout_t       [     NUM_LINKS-1:0][NUM_CLASSES-1:0] cfg_fanout,
    input threshold_t    [     NUM_PAIRS-1:0]                   cfg_threshold,
    input logic                                                 config_err_valid,
    input config_flags_t                                        config_err_flags,
    input config_flags_t                                        config_flags_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  grant_in_cells :
  assert property (decide && room_hold_s1 |-> int'(decide_cells) <= int'(grant_pool))
  else $error("ptl_credit_grant_chk: grant of %0d cells with %0d unpromised past the margin",
              decide_cells, grant_pool);

  grant_in_desc :
  assert property (decide && room_desc_limit_s1 |->
                   int'(decide_cells) * int'(room_fanout_s1) <= int'(desc_pool) + 1)
  else
    $error("ptl_credit_grant_chk: grant of %0d cells at fan-out %0d with %0d descriptors",
           decide_cells, room_fanout_s1, desc_pool);

  for (genvar k = 0; k < NUM_PAIRS; k++) begin : g_pair
    promise_in_fanout :
    assert property (int'(promise_desc[k]) <= int'(promise_cells[k]) * ((1 << FANOUT_W) - 1))
    else $error("ptl_credit_grant_chk: pair %0d promises %0d descriptors for %0d cells", k,
                promise_desc[k], promise_cells[k]);
  end

  // Grants and traffic never take the cell commitments past their limit.
  // Only a write of a reservation or a class mode can, and the error then
  // follows within six cycles.
  localparam int unsigned WRITE_AGE = 8;

  logic [$clog2(WRITE_AGE+1)-1:0] write_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_age <= '0;
    end else if (!$stable(cfg_hold) || !$stable(cfg_threshold) || !$stable(cfg_fanout)) begin
      write_age <= '0;
    end else if (write_age != WRITE_AGE) begin
      write_age <= write_age + 1'b1;
    end
  end

  config_entry :
  assert property (config_err_valid |-> config_err_flags != '0)
  else $error("ptl_credit_grant_chk: configuration error with no limit past");

  cells_past_after_write :
  assert property (config_err_valid && config_err_flags.cells_over && !$past(
      config_flags_q.cells_over
  ) |-> write_age < WRITE_AGE)
  else $error("ptl_credit_grant_chk: cell commitments past their limit without a write");

endmodule

bind ptl_credit_grant ptl_credit_grant_chk credit_grant_chk (.*);
