// Put-back store of the preemptable link contexts. Every copy dispatched to
// such a context is recorded here until its link reports it done, when it is
// released, or put back. After a put-back the context stops, and once every
// copy has been reported and fetched the put-back copies are pushed to the
// heads of their queues, newest first, so each queue gets them back in order.
// A port that goes down during a put-back keeps its episode, and every copy
// from the first put back on is pushed back as if the link had reported it so.
module ptl_sched_putback
  import ptl_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned WORDS_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_LINKS-1:0] port_down,

    // Copies dispatched, one a cycle
    input logic                            record_valid,
    input logic    [$clog2(NUM_LINKS)-1:0] record_link,
    input queue_t                          record_queue,
    input qentry_t                         record_entry,

    // Copies fully read by their reader, and whether the reader dropped them
    input logic [NUM_LINKS-1:0] fetched_valid,
    input logic [NUM_LINKS-1:0] fetched_discarded,

    // Done and put-back reports of the links
    input logic      [NUM_LINKS-1:0] report_valid,
    input port_evt_t [NUM_LINKS-1:0] report_evt,

    // No dequeue of the context still on its way to the record
    input  logic [NUM_LINKS-1:0] link_idle,
    output logic [NUM_LINKS-1:0] link_stop,
    output logic [NUM_LINKS-1:0] link_resume,
    output logic [NUM_LINKS-1:0] link_restored,
    output logic [NUM_LINKS-1:0] link_discard,

    output logic     release_valid,
    output release_t release_copy,
    input  logic     release_ready,

    output logic                  push_valid,
    output queue_t                push_queue,
    output qentry_t               push_entry,
    output logic    [WORDS_W-1:0] push_words,
    input  logic                  push_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned LINK_W = $clog2(NUM_LINKS);

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    queue_t  qid;
    qentry_t entry;
  } record_t;

  // The wrap bit only tells full from empty
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] slot(input ptr_t p);
    return p[IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pointers per link, oldest first: release (rd), lost up to (lost), put
  // back from (pb), reported up to (rep), fetched up to (fet), written (wr)
  record_t [NUM_LINKS-1:0][DEPTH-1:0]              store;
  logic    [NUM_LINKS-1:0][DEPTH-1:0]              dropped;
  ptr_t    [NUM_LINKS-1:0]                         rd;
  ptr_t    [NUM_LINKS-1:0]                         lost;
  ptr_t    [NUM_LINKS-1:0]                         pb;
  ptr_t    [NUM_LINKS-1:0]                         rep;
  ptr_t    [NUM_LINKS-1:0]                         fet;
  ptr_t    [NUM_LINKS-1:0]                         wr;
  logic    [NUM_LINKS-1:0]                         putting_back;
  logic    [NUM_LINKS-1:0]                         down_in_putback;
  logic    [NUM_LINKS-1:0]                         down_q;

  // Offsets from the release pointer
  ptr_t    [NUM_LINKS-1:0]                         count;
  ptr_t    [NUM_LINKS-1:0]                         lost_off;
  ptr_t    [NUM_LINKS-1:0]                         pb_off;
  ptr_t    [NUM_LINKS-1:0]                         rep_off;
  ptr_t    [NUM_LINKS-1:0]                         fet_off;

  logic    [NUM_LINKS-1:0]                         report_done;
  logic    [NUM_LINKS-1:0]                         report_putback;
  logic    [NUM_LINKS-1:0]                         down_edge;
  logic    [NUM_LINKS-1:0]                         release_request;
  logic    [NUM_LINKS-1:0]                         release_grant;
  logic    [NUM_LINKS-1:0]                         restore_request;
  logic    [NUM_LINKS-1:0]                         restore_grant;
  logic    [NUM_LINKS-1:0]                         push_busy;
  logic                                            release_load;
  logic                                            push_load;
  logic    [   LINK_W-1:0]                         push_link;

  // Wire words of each copy's aborted attempt, from its put-back report
  logic    [NUM_LINKS-1:0][DEPTH-1:0][WORDS_W-1:0] attempt_words;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      count[l] = wr[l] - rd[l];
      lost_off[l] = lost[l] - rd[l];
      pb_off[l] = pb[l] - rd[l];
      rep_off[l] = rep[l] - rd[l];
      fet_off[l] = fet[l] - rd[l];
      down_edge[l] = port_down[l] && !down_q[l];

      // A link in reset reports nothing, and what it sent before is lost
      report_done[l] = report_valid[l] && !port_down[l] && (report_evt[l].kind == EVT_DONE)
                       && (rep_off[l] != count[l]);
      report_putback[l] = report_valid[l] && !port_down[l]
                          && (report_evt[l].kind == EVT_PUTBACK) && (rep_off[l] != count[l]);

      // Release of the oldest copy once it is read and either sent, dropped
      // by its reader or lost in a link reset
      release_request[l] = (count[l] != '0) && (fet_off[l] != '0)
                           && ((rep_off[l] != '0) || dropped[l][slot(rd[l])] ||
          (lost_off[l] != '0)) && !(putting_back[l] && (pb_off[l] == '0));

      // Push back once everything is reported, read and released up to the
      // first copy put back
      restore_request[l] = putting_back[l] && link_idle[l] && !port_down[l]
                           && (pb_off[l] == '0) && (lost_off[l] == '0) && (count[l] != '0)
                           && (rep_off[l] == count[l]) && (fet_off[l] == count[l]);

      push_busy[l] = push_valid && (push_link == LINK_W'(l));

      link_stop[l] = putting_back[l] || (32'(count[l]) >= DEPTH);

      // The link that comes back up knows nothing of the put-back, so the
      // reader drops what is left of these copies rather than send it. The
      // flag rises in the cycle the reset is seen, so that the port-down
      // count leaves out every copy pushed back.
      link_discard[l] = down_in_putback[l] || (port_down[l] && putting_back[l]);
    end
  end

  // Release output
  assign release_load = !release_valid || release_ready;

  ptl_rr_arb #(
      .N(NUM_LINKS)
  ) u_release_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (release_request),
      .advance(release_load),
      .grant  (release_grant)
  );

  record_t release_record;
  port_t   release_port;

  // The link counts its own copies, so a release carries no count
  always_comb begin
    release_record = '0;
    release_port   = '0;
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (release_grant[l]) begin
        release_record = store[l][slot(rd[l])];
        release_port   = port_t'(l);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else if (release_load) begin
      release_valid <= (release_request != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (release_load && (release_request != '0)) begin
      release_copy         <= '0;
      release_copy.desc    <= release_record.entry.desc;
      release_copy.head    <= release_record.entry.head;
      release_copy.eg_port <= release_port;
      release_copy.tclass  <= release_record.qid[CLASS_W-1:0];
      release_copy.cells   <= cells_of(release_record.entry.len);
    end
  end

  // Head pushes, one link at a time, lowest first
  assign push_load = !push_valid || push_ready;

  always_comb begin
    restore_grant = '0;
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (restore_request[l] && !push_busy[l] && (restore_grant == '0)) begin
        restore_grant[l] = push_load;
      end
    end
  end

  record_t               restore_record;
  logic    [WORDS_W-1:0] restore_words;

  always_comb begin
    restore_record = '0;
    restore_words  = '0;
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (restore_grant[l]) begin
        restore_record = store[l][slot(wr[l]-1'b1)];
        restore_words  = attempt_words[l][slot(wr[l]-1'b1)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      push_link  <= '0;
    end else if (push_load) begin
      push_valid <= (restore_grant != '0);
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (restore_grant[l]) push_link <= LINK_W'(l);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restore_grant != '0) begin
      push_queue <= restore_record.qid;
      push_entry <= restore_record.entry;
      push_words <= restore_words;
    end
  end

  // Pointer updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd            <= '0;
      lost          <= '0;
      pb            <= '0;
      rep           <= '0;
      fet           <= '0;
      wr            <= '0;
      putting_back  <= '0;
      down_in_putback <= '0;
      down_q        <= '0;
      link_resume   <= '0;
      link_restored <= '0;
    end else begin
      down_q        <= port_down;
      link_restored <= '0;
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        automatic logic released = release_load && release_grant[l];
        automatic logic recorded = record_valid && (record_link == LINK_W'(l));

        if (released) rd[l] <= rd[l] + 1'b1;

        // Trailing pointers follow the release
        if (down_edge[l] && !putting_back[l]) begin
          lost[l] <= fet[l];
        end else if (released && (lost_off[l] == '0)) begin
          lost[l] <= rd[l] + 1'b1;
        end

        if (report_done[l] || report_putback[l]) begin
          rep[l] <= rep[l] + 1'b1;
        end else if (down_in_putback[l] || (down_edge[l] && putting_back[l])) begin
          rep[l] <= wr[l];
        end else if (released && (rep_off[l] == '0)) begin
          rep[l] <= rd[l] + 1'b1;
        end

        if (fetched_valid[l]) fet[l] <= fet[l] + 1'b1;

        if (recorded) begin
          wr[l] <= wr[l] + 1'b1;
        end else if (restore_grant[l]) begin
          wr[l]  <= wr[l] - 1'b1;
          rep[l] <= wr[l] - 1'b1;
          fet[l] <= wr[l] - 1'b1;
        end

        // Put-back episode
        if (report_putback[l] && !putting_back[l]) begin
          putting_back[l] <= 1'b1;
          pb[l]           <= rep[l];
        end else if (putting_back[l] && (pb_off[l] == '0) && (count[l] == '0) && !push_busy[l]) begin
          putting_back[l]  <= 1'b0;
          link_restored[l] <= 1'b1;
        end

        if (down_edge[l]) begin
          link_resume[l] <= 1'b0;
        end else if (putting_back[l] && (pb_off[l] == '0) && (count[l] == '0) && !push_busy[l]) begin
          link_resume[l] <= 1'b1;
        end else if (recorded) begin
          link_resume[l] <= 1'b0;
        end

        if (down_edge[l] && putting_back[l]) begin
          down_in_putback[l] <= 1'b1;
        end else if (restore_grant[l] || !putting_back[l]) begin
          down_in_putback[l] <= 1'b0;
        end
      end
    end
  end

  // Records
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (record_valid && (record_link == LINK_W'(l))) begin
        store[l][slot(wr[l])].qid   <= record_queue;
        store[l][slot(wr[l])].entry <= record_entry;
      end
    end
  end

  // A count too wide for the record cannot come from a packet of at most
  // 1,518 bytes, so it is kept at the largest value. A copy pushed back after
  // a port-down gets no report, so its count starts at zero.
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (record_valid && (record_link == LINK_W'(l))) begin
        attempt_words[l][slot(wr[l])] <= '0;
      end
      if (report_putback[l]) begin
        attempt_words[l][slot(rep[l])] <= ((report_evt[l].value >> WORDS_W) != '0) ? '1 :
            WORDS_W'(report_evt[l].value);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (record_valid && (record_link == LINK_W'(l))) begin
          dropped[l][slot(wr[l])] <= 1'b0;
        end
        if (fetched_valid[l]) begin
          dropped[l][slot(fet[l])] <= fetched_discarded[l] || port_down[l];
        end
      end
    end
  end

endmodule
