// Ingress cell assembly for the 19 receive contexts.
//
// Each port word is steered to its context (an endpoint link splits into an
// express and a preemptable context by the word's express flag), and every
// context stages its own cells. Five shared outputs are arbitrated among the
// contexts: free-cell pops, held-cell returns, cell writes, header requests and
// commits. Express network contexts win first, other network contexts next and
// the host context only takes what they leave, except at the commit pick,
// where the uplinks go ahead of the links, a waiting level is served within a
// bound and the levels that can wait stop at COMMIT_COPIES copies ahead of
// admission. Every pop is checked against
// the unpromised cells: credited frames may take them down to zero and
// everything else down to the cell margin.
module ptl_ingress
  import ptl_pkg::*;
#(
    parameter int unsigned IDLE_CYCLES = 320,
    parameter int unsigned MAX_CELLS = 30,
    parameter int unsigned CELL_MARGIN = POOL_CELL_MARGIN,
    parameter int unsigned COMMIT_WAIT = 32,
    parameter int unsigned COMMIT_COPIES = 24,
    parameter int unsigned DUE_COPIES = 34,
    parameter int unsigned COMMIT_OVERDUE = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic   [NUM_PORTS-1:0] xing_ingress_valid,
    input  xword_t [NUM_PORTS-1:0] xing_ingress_word,
    output logic   [NUM_PORTS-1:0] ingress_xing_ready,
    input  logic   [NUM_PORTS-1:0] xing_ingress_port_up,

    input  logic  bufmgr_ingress_cell_valid,
    input  cell_t bufmgr_ingress_cell,
    output logic  ingress_bufmgr_cell_pop,

    output logic  ingress_bufmgr_spare_valid,
    output cell_t ingress_bufmgr_spare,
    input  logic  bufmgr_ingress_spare_ready,

    output logic     ingress_bufmgr_cellwr_valid,
    output cell_wr_t ingress_bufmgr_cellwr,
    input  logic     bufmgr_ingress_cellwr_ready,

    output logic     ingress_parser_hdr_valid,
    output hdr_req_t ingress_parser_hdr,
    input  logic     parser_ingress_hdr_ready,

    input logic        fdb_ingress_lookup_valid,
    input lookup_rsp_t fdb_ingress_lookup,

    output logic    ingress_admit_commit_valid,
    output commit_t ingress_admit_commit,
    input  logic    admit_ingress_commit_ready,

    input logic bufmgr_ingress_init_done,
    input logic admit_ingress_host_hold,
    // One pulse per frame as it leaves the first stage of admission
    input logic admit_ingress_frame_done,

    // Unpromised pool and the classes that hold credit on each link
    input logic [     CELL_W:0]                  bufmgr_ingress_free_cells,
    input logic [     CELL_W:0]                  credit_ingress_promised_cells,
    input logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] cfg_ingress_hold
);

  localparam int unsigned HDR_BYTES = 32;
  localparam logic [NUM_CTX-1:0] HOST_MASK = NUM_CTX'(1) << HOST_CTX;
  localparam logic [NUM_CTX-1:0] NET_MASK = ~HOST_MASK;
  localparam logic [NUM_CTX-1:0] LINK_MASK = (NUM_CTX'(1) << UPLINK_CTX_BASE) - 1'b1;
  localparam logic [NUM_CTX-1:0] UPLINK_MASK = NET_MASK & ~LINK_MASK;

  function automatic port_t port_of_ctx(input int unsigned ctx);
    if (ctx < UPLINK_CTX_BASE) begin
      return port_t'(ctx / 2);
    end
    return port_t'(ctx - UPLINK_CTX_BASE + UPLINK_PORT_BASE);
  endfunction

  // Context signals
  logic     [NUM_CTX-1:0] ctx_word_valid;
  logic     [NUM_CTX-1:0] ctx_word_ready;
  logic     [NUM_CTX-1:0] ctx_port_up;
  logic     [NUM_CTX-1:0] ctx_alloc_req;
  logic     [NUM_CTX-1:0] ctx_alloc_credited;
  logic     [NUM_CTX-1:0] ctx_alloc_grant;
  logic     [NUM_CTX-1:0] ctx_spare_req;
  logic     [NUM_CTX-1:0] ctx_spare_grant;
  cell_t                  ctx_spare_cell       [NUM_CTX];
  logic     [NUM_CTX-1:0] ctx_cellwr_req;
  logic     [NUM_CTX-1:0] ctx_cellwr_grant;
  logic     [NUM_CTX-1:0] ctx_cellwr_last_done;
  cell_wr_t               ctx_cellwr           [NUM_CTX];
  logic     [NUM_CTX-1:0] ctx_hdr_req;
  logic     [NUM_CTX-1:0] ctx_hdr_grant;
  logic     [      255:0] ctx_hdr_data         [NUM_CTX];
  len_t                   ctx_hdr_len          [NUM_CTX];
  logic     [NUM_CTX-1:0] ctx_hdr_class_valid;
  class_t                 ctx_hdr_class        [NUM_CTX];
  logic     [NUM_CTX-1:0] ctx_lookup_valid;
  logic     [NUM_CTX-1:0] ctx_commit_req;
  logic     [NUM_CTX-1:0] ctx_commit_grant;
  commit_t                ctx_commit           [NUM_CTX];
  logic     [NUM_CTX-1:0] ctx_express;

  // Word steering
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_steer
    localparam port_t PORT = port_of_ctx(c);
    if (c < UPLINK_CTX_BASE) begin : g_link
      localparam bit KIND_EXPRESS = (c % 2 == 0);
      assign ctx_word_valid[c] = xing_ingress_valid[PORT] &&
          (xing_ingress_word[PORT].express == KIND_EXPRESS);
    end else begin : g_single
      assign ctx_word_valid[c] = xing_ingress_valid[PORT];
    end
    assign ctx_port_up[c] = xing_ingress_port_up[PORT];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
    if (p < NUM_LINKS) begin : g_link
      assign ingress_xing_ready[p] = xing_ingress_word[p].express ?
          ctx_word_ready[2*p] : ctx_word_ready[2*p+1];
    end else begin : g_single
      assign ingress_xing_ready[p] = ctx_word_ready[p-UPLINK_PORT_BASE+UPLINK_CTX_BASE];
    end
  end

  // Pool gate. The counts do not show the pop of this cycle, and the gate is
  // used for the pop of the next, so both floors are raised by two.
  localparam int unsigned POOL_W = CELL_W + 2;

  logic signed [POOL_W-1:0] unpromised;
  logic                     take_credited_q;
  logic                     take_open_q;

  assign unpromised = POOL_W'(bufmgr_ingress_free_cells) - POOL_W'(credit_ingress_promised_cells);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_credited_q <= 1'b0;
      take_open_q     <= 1'b0;
    end else begin
      take_credited_q <= unpromised >= POOL_W'(2);
      take_open_q     <= unpromised >= POOL_W'(CELL_MARGIN + 2);
    end
  end

  // Contexts
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    localparam port_t PORT = port_of_ctx(c);

    logic [NUM_CLASSES-1:0] ctx_hold;

    if (c < UPLINK_CTX_BASE) begin : g_hold
      assign ctx_hold = cfg_ingress_hold[PORT];
    end else begin : g_no_hold
      assign ctx_hold = '0;
    end

    assign ctx_lookup_valid[c] = fdb_ingress_lookup_valid && (fdb_ingress_lookup.ctx == ctx_t'(c));

    ptl_ingress_ctx #(
        .CTX        (c),
        .MAX_CELLS  (MAX_CELLS),
        .IDLE_CYCLES(IDLE_CYCLES)
    ) u_ctx (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_done       (bufmgr_ingress_init_done),
        .port_up         (ctx_port_up[c]),
        .word_valid      (ctx_word_valid[c]),
        .word            (xing_ingress_word[PORT]),
        .word_ready      (ctx_word_ready[c]),
        .hold_classes    (ctx_hold),
        .pool_open       (take_open_q),
        .alloc_req       (ctx_alloc_req[c]),
        .alloc_credited  (ctx_alloc_credited[c]),
        .alloc_grant     (ctx_alloc_grant[c]),
        .alloc_cell      (bufmgr_ingress_cell),
        .spare_req       (ctx_spare_req[c]),
        .spare_cell      (ctx_spare_cell[c]),
        .spare_grant     (ctx_spare_grant[c]),
        .cellwr_req      (ctx_cellwr_req[c]),
        .cellwr          (ctx_cellwr[c]),
        .cellwr_grant    (ctx_cellwr_grant[c]),
        .cellwr_last_done(ctx_cellwr_last_done[c]),
        .hdr_req         (ctx_hdr_req[c]),
        .hdr_data        (ctx_hdr_data[c]),
        .hdr_len         (ctx_hdr_len[c]),
        .hdr_class_valid (ctx_hdr_class_valid[c]),
        .hdr_class       (ctx_hdr_class[c]),
        .hdr_grant       (ctx_hdr_grant[c]),
        .lookup_valid    (ctx_lookup_valid[c]),
        .lookup_parse    (fdb_ingress_lookup.parse),
        .lookup_fdb      (fdb_ingress_lookup.fdb),
        .commit_req      (ctx_commit_req[c]),
        .commit          (ctx_commit[c]),
        .commit_grant    (ctx_commit_grant[c]),
        .express         (ctx_express[c])
    );
  end

  // Free-cell pops
  logic [NUM_CTX-1:0] alloc_grant;
  logic               alloc_any;
  logic               alloc_take;
  logic [NUM_CTX-1:0] alloc_allowed;
  logic [NUM_CTX-1:0] alloc_req;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      alloc_allowed[c] = ctx_alloc_credited[c] ? take_credited_q : take_open_q;
    end
  end

  assign alloc_req = ctx_alloc_req & alloc_allowed;

  // Express network, other network, host
  logic [2:0][NUM_CTX-1:0] alloc_levels;

  assign alloc_levels[0] = alloc_req & ctx_express & NET_MASK;
  assign alloc_levels[1] = alloc_req & ~ctx_express & NET_MASK;
  assign alloc_levels[2] = alloc_req & HOST_MASK & {NUM_CTX{!admit_ingress_host_hold}};

  assign alloc_take = bufmgr_ingress_cell_valid && alloc_any;
  assign ingress_bufmgr_cell_pop = alloc_take;
  assign ctx_alloc_grant = alloc_take ? alloc_grant : '0;

  ptl_ingress_pick #(
      .N(NUM_CTX)
  ) u_alloc_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(alloc_levels),
      .hold('0),
      .hold_due('0),
      .take(alloc_take),
      .grant(alloc_grant),
      .any(alloc_any)
  );

  // Held-cell returns
  logic  [NUM_CTX-1:0] spare_grant;
  logic                spare_load;
  cell_t               spare_pick;

  ptl_rr_arb #(
      .N(NUM_CTX)
  ) u_spare_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ctx_spare_req),
      .advance(spare_load),
      .grant  (spare_grant)
  );

  assign spare_load = (|ctx_spare_req) &&
      (!ingress_bufmgr_spare_valid || bufmgr_ingress_spare_ready);
  assign ctx_spare_grant = spare_load ? spare_grant : '0;

  always_comb begin
    spare_pick = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      spare_pick |= spare_grant[c] ? ctx_spare_cell[c] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_bufmgr_spare_valid <= 1'b0;
    end else if (spare_load) begin
      ingress_bufmgr_spare_valid <= 1'b1;
    end else if (bufmgr_ingress_spare_ready) begin
      ingress_bufmgr_spare_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_load) begin
      ingress_bufmgr_spare <= spare_pick;
    end
  end

  // Cell writes
  logic     [         NUM_CTX-1:0] cellwr_grant;
  logic                            cellwr_any;
  logic                            cellwr_load;
  logic                            cellwr_accept;
  cell_wr_t                        cellwr_pick;
  ctx_t                            cellwr_pick_ctx;
  logic     [$bits(cell_wr_t)-1:0] cellwr_bits;
  ctx_t                            cellwr_ctx_q;

  assign cellwr_accept = ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready;
  assign cellwr_load = cellwr_any && (!ingress_bufmgr_cellwr_valid || bufmgr_ingress_cellwr_ready);
  assign ctx_cellwr_grant = cellwr_load ? cellwr_grant : '0;

  logic [2:0][NUM_CTX-1:0] cellwr_levels;

  assign cellwr_levels[0] = ctx_cellwr_req & ctx_express & NET_MASK;
  assign cellwr_levels[1] = ctx_cellwr_req & ~ctx_express & NET_MASK;
  assign cellwr_levels[2] = ctx_cellwr_req & HOST_MASK;

  ptl_ingress_pick #(
      .N(NUM_CTX)
  ) u_cellwr_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(cellwr_levels),
      .hold('0),
      .hold_due('0),
      .take(cellwr_load),
      .grant(cellwr_grant),
      .any(cellwr_any)
  );

  always_comb begin
    cellwr_bits = '0;
    cellwr_pick_ctx = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      cellwr_bits |= {$bits(cell_wr_t) {cellwr_grant[c]}} & $bits(cell_wr_t)'(ctx_cellwr[c]);
      cellwr_pick_ctx |= cellwr_grant[c] ? ctx_t'(c) : '0;
    end
    cellwr_pick = cell_wr_t'(cellwr_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_bufmgr_cellwr_valid <= 1'b0;
    end else if (cellwr_load) begin
      ingress_bufmgr_cellwr_valid <= 1'b1;
    end else if (bufmgr_ingress_cellwr_ready) begin
      ingress_bufmgr_cellwr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cellwr_load) begin
      ingress_bufmgr_cellwr <= cellwr_pick;
      cellwr_ctx_q <= cellwr_pick_ctx;
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_last_done
    assign ctx_cellwr_last_done[c] = cellwr_accept && ingress_bufmgr_cellwr.last &&
        (cellwr_ctx_q == ctx_t'(c));
  end

  // Header requests
  logic     [NUM_CTX-1:0] hdr_grant;
  logic                   hdr_any;
  logic                   hdr_load;
  hdr_req_t               hdr_pick;
  len_t                   hdr_pick_len;
  logic     [      255:0] hdr_masked;

  assign hdr_load = hdr_any && (!ingress_parser_hdr_valid || parser_ingress_hdr_ready);
  assign ctx_hdr_grant = hdr_load ? hdr_grant : '0;

  logic [2:0][NUM_CTX-1:0] hdr_levels;

  assign hdr_levels[0] = ctx_hdr_req & ctx_express & NET_MASK;
  assign hdr_levels[1] = ctx_hdr_req & ~ctx_express & NET_MASK;
  assign hdr_levels[2] = ctx_hdr_req & HOST_MASK;

  ptl_ingress_pick #(
      .N(NUM_CTX)
  ) u_hdr_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(hdr_levels),
      .hold('0),
      .hold_due('0),
      .take(hdr_load),
      .grant(hdr_grant),
      .any(hdr_any)
  );

  always_comb begin
    hdr_pick = '0;
    hdr_pick_len = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (hdr_grant[c]) begin
        hdr_pick.ctx |= ctx_t'(c);
        hdr_pick.port |= port_of_ctx(c);
        hdr_pick.class_valid |= ctx_hdr_class_valid[c];
        hdr_pick.tclass |= ctx_hdr_class[c];
        hdr_pick.header |= ctx_hdr_data[c];
        hdr_pick_len |= ctx_hdr_len[c];
      end
    end
  end

  // Bytes past the end of a short frame are sent as zeros
  always_comb begin
    for (int unsigned i = 0; i < HDR_BYTES; i++) begin
      hdr_masked[8*i+:8] = (hdr_pick_len > len_t'(i)) ? hdr_pick.header[8*i+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_parser_hdr_valid <= 1'b0;
    end else if (hdr_load) begin
      ingress_parser_hdr_valid <= 1'b1;
    end else if (parser_ingress_hdr_ready) begin
      ingress_parser_hdr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_load) begin
      ingress_parser_hdr.ctx <= hdr_pick.ctx;
      ingress_parser_hdr.port <= hdr_pick.port;
      ingress_parser_hdr.class_valid <= hdr_pick.class_valid;
      ingress_parser_hdr.tclass <= hdr_pick.tclass;
      ingress_parser_hdr.header <= hdr_masked;
    end
  end

  // Commits
  logic    [        NUM_CTX-1:0] commit_grant;
  logic                          commit_any;
  logic                          commit_load;
  commit_t                       commit_pick;
  logic    [$bits(commit_t)-1:0] commit_bits;

  assign commit_load = commit_any && (!ingress_admit_commit_valid || admit_ingress_commit_ready);
  assign ctx_commit_grant = commit_load ? commit_grant : '0;

  // Copies ahead of admission's copy stage. Every committed frame enters a
  // FIFO with its destination count until admission reports it out of its
  // first stage. At most 19 frames fit there (the output register, two input
  // stages and eight credited entries of the stream filter, and eight in FRER,
  // whose credit covers a frame until admission reports it).
  localparam int unsigned FLIGHT_FRAMES = 19;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_FRAMES + 1);
  localparam int unsigned COPY_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned SUM_W = $clog2(FLIGHT_FRAMES * NUM_PORTS + 1);

  logic [ NUM_CTX-1:0][COPY_W-1:0] ctx_copies;
  logic [  COPY_W-1:0]             pick_copies;
  logic [  COPY_W-1:0]             done_copies;
  logic [   SUM_W-1:0]             ahead_copies;
  logic [   SUM_W-1:0]             ahead_next;
  // Fill flags and level are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            flight_full;
  logic                            flight_empty;
  logic [FLIGHT_W-1:0]             flight_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Destinations of each context's frame, the input port left out
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      port_mask_t dest;
      dest = ctx_commit[c].meta.directed ? port_mask_t'(ctx_commit[c].meta.dest_mask) :
          ctx_commit[c].fdb.dest_mask;
      dest[port_of_ctx(c)] = 1'b0;
      ctx_copies[c] = (dest == '0) ? COPY_W'(1) : COPY_W'($unsigned($countones(dest)));
    end
  end

  always_comb begin
    pick_copies = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      pick_copies |= commit_grant[c] ? ctx_copies[c] : '0;
    end
  end

  ptl_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(FLIGHT_FRAMES)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (commit_load),
      .push_data(pick_copies),
      .full     (flight_full),
      .pop      (admit_ingress_frame_done),
      .pop_data (done_copies),
      .empty    (flight_empty),
      .count    (flight_count)
  );

  assign ahead_next = ahead_copies + (commit_load ? SUM_W'(pick_copies) : '0)
      - (admit_ingress_frame_done ? SUM_W'(done_copies) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_copies <= '0;
    end else begin
      ahead_copies <= ahead_next;
    end
  end

  // Uplinks commit first. Their copies alone can nearly fill the copy stage
  // of admission, and they cannot be held back, while the links wait on
  // credit and the host on s_axis_tready. Then express frames (express link
  // contexts, and the host's frame when it is express), other links and the
  // other host frames, where a level that has waited through COMMIT_WAIT
  // commits goes ahead of the other two once, so express floods shut out no
  // link.
  logic [3:0][NUM_CTX-1:0] commit_levels;
  logic [3:0]              commit_hold;
  logic [3:0]              commit_hold_due;

  assign commit_levels[0] = ctx_commit_req & UPLINK_MASK;
  assign commit_levels[1] = ctx_commit_req & ctx_express & ~UPLINK_MASK;
  assign commit_levels[2] = ctx_commit_req & ~ctx_express & LINK_MASK;
  assign commit_levels[3] = ctx_commit_req & ~ctx_express & HOST_MASK;

  // The two levels that can wait are held while their frame would find more
  // than COMMIT_COPIES copies ahead of it, because an express frame committed
  // behind it would wait for all of them. A level that is due may pass up to
  // DUE_COPIES, so its turns cannot take the copy stage from the express
  // frames while a stall is paid back, and after COMMIT_OVERDUE more takes it
  // goes anyway. The holds are registered from the next count and this
  // cycle's largest frame of the level, so a frame that starts to wait in
  // this cycle can pass them by its own copies once.
  logic [1:0][COPY_W-1:0] level_copies;

  always_comb begin
    level_copies = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (commit_levels[l+2][c] && (ctx_copies[c] > level_copies[l])) begin
          level_copies[l] = ctx_copies[c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_hold     <= '0;
      commit_hold_due <= '0;
    end else begin
      commit_hold[1:0]     <= '0;
      commit_hold_due[1:0] <= '0;
      for (int unsigned l = 0; l < 2; l++) begin
        commit_hold[l+2] <= (ahead_next != '0) &&
            (32'(ahead_next) + 32'(level_copies[l]) > COMMIT_COPIES);
        commit_hold_due[l+2] <= (ahead_next != '0) &&
            (32'(ahead_next) + 32'(level_copies[l]) > DUE_COPIES);
      end
    end
  end

  ptl_ingress_pick #(
      .N            (NUM_CTX),
      .LEVELS       (4),
      .FIXED_LEVELS (1),
      .WAIT_LIMIT   (COMMIT_WAIT),
      .OVERDUE_LIMIT(COMMIT_OVERDUE)
  ) u_commit_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(commit_levels),
      .hold(commit_hold),
      .hold_due(commit_hold_due),
      .take(commit_load),
      .grant(commit_grant),
      .any(commit_any)
  );

  always_comb begin
    commit_bits = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      commit_bits |= {$bits(commit_t) {commit_grant[c]}} & $bits(commit_t)'(ctx_commit[c]);
    end
    commit_pick = commit_t'(commit_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_admit_commit_valid <= 1'b0;
    end else if (commit_load) begin
      ingress_admit_commit_valid <= 1'b1;
    end else if (admit_ingress_commit_ready) begin
      ingress_admit_commit_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_load) begin
      ingress_admit_commit <= commit_pick;
    end
  end

endmodule
