// Unit testbench of ptl_ingress with models of the buffer manager, lookup and admission

module tb;
  import ptl_pkg::*;

  localparam int unsigned IDLE_TICK = 40;
  localparam int unsigned LOOKUP_DELAY = 5;
  localparam int unsigned PORT_FIFO_DEPTH = 512;
  localparam int unsigned NET_FIFO_LIMIT = 24;
  localparam int unsigned MAX_CELLS = 30;
  localparam int unsigned COMMIT_WAIT = 32;
  localparam int unsigned COMMIT_COPIES = 24;
  localparam int unsigned DUE_COPIES = 34;
  localparam int unsigned COMMIT_OVERDUE = 16;
  localparam int unsigned MAX_COPIES = NUM_PORTS - 1;

  // Admission model: a frame leaves its first stage at least DONE_DELAY
  // cycles after its commit is taken, and at most FLIGHT_FRAMES - 1 frames
  // are taken and not yet reported, as the stream units allow
  localparam int unsigned DONE_DELAY = 13;
  localparam int unsigned FLIGHT_FRAMES = 19;

  // Wire rates in 1/1024 byte per core cycle: 2.5 and 10 Gb/s at 320 MHz
  localparam int unsigned LINK_RATE = 1000;
  localparam int unsigned UPLINK_RATE = 4000;
  localparam int unsigned HOST_RATE = 4000;
  localparam int unsigned LINK_GAP = 11;
  localparam int unsigned UPLINK_GAP = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  // DUT ports
  logic [NUM_PORTS-1:0] xing_ingress_valid;
  xword_t [NUM_PORTS-1:0] xing_ingress_word;
  logic [NUM_PORTS-1:0] ingress_xing_ready;
  logic [NUM_PORTS-1:0] xing_ingress_port_up;
  logic bufmgr_ingress_cell_valid;
  cell_t bufmgr_ingress_cell;
  logic ingress_bufmgr_cell_pop;
  logic ingress_bufmgr_spare_valid;
  cell_t ingress_bufmgr_spare;
  logic bufmgr_ingress_spare_ready;
  logic ingress_bufmgr_cellwr_valid;
  cell_wr_t ingress_bufmgr_cellwr;
  logic bufmgr_ingress_cellwr_ready;
  logic ingress_parser_hdr_valid;
  hdr_req_t ingress_parser_hdr;
  logic parser_ingress_hdr_ready;
  logic fdb_ingress_lookup_valid;
  lookup_rsp_t fdb_ingress_lookup;
  logic ingress_admit_commit_valid;
  commit_t ingress_admit_commit;
  logic admit_ingress_commit_ready;
  logic bufmgr_ingress_init_done;
  logic admit_ingress_host_hold;
  logic admit_ingress_frame_done;
  logic [CELL_W:0] free_cells;
  logic [CELL_W:0] promised_cells;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] hold;

  ptl_ingress #(
      .IDLE_CYCLES(IDLE_TICK),
      .MAX_CELLS   (MAX_CELLS),
      .COMMIT_WAIT (COMMIT_WAIT),
      .COMMIT_COPIES(COMMIT_COPIES),
      .DUE_COPIES(DUE_COPIES),
      .COMMIT_OVERDUE(COMMIT_OVERDUE)
  ) dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .xing_ingress_valid         (xing_ingress_valid),
      .xing_ingress_word          (xing_ingress_word),
      .ingress_xing_ready         (ingress_xing_ready),
      .xing_ingress_port_up       (xing_ingress_port_up),
      .bufmgr_ingress_cell_valid  (bufmgr_ingress_cell_valid),
      .bufmgr_ingress_cell        (bufmgr_ingress_cell),
      .ingress_bufmgr_cell_pop    (ingress_bufmgr_cell_pop),
      .ingress_bufmgr_spare_valid (ingress_bufmgr_spare_valid),
      .ingress_bufmgr_spare       (ingress_bufmgr_spare),
      .bufmgr_ingress_spare_ready (bufmgr_ingress_spare_ready),
      .ingress_bufmgr_cellwr_valid(ingress_bufmgr_cellwr_valid),
      .ingress_bufmgr_cellwr      (ingress_bufmgr_cellwr),
      .bufmgr_ingress_cellwr_ready(bufmgr_ingress_cellwr_ready),
      .ingress_parser_hdr_valid   (ingress_parser_hdr_valid),
      .ingress_parser_hdr         (ingress_parser_hdr),
      .parser_ingress_hdr_ready   (parser_ingress_hdr_ready),
      .fdb_ingress_lookup_valid   (fdb_ingress_lookup_valid),
      .fdb_ingress_lookup         (fdb_ingress_lookup),
      .ingress_admit_commit_valid (ingress_admit_commit_valid),
      .ingress_admit_commit       (ingress_admit_commit),
      .admit_ingress_commit_ready (admit_ingress_commit_ready),
      .bufmgr_ingress_init_done   (bufmgr_ingress_init_done),
      .admit_ingress_host_hold    (admit_ingress_host_hold),
      .admit_ingress_frame_done   (admit_ingress_frame_done),
      .bufmgr_ingress_free_cells  (free_cells),
      .credit_ingress_promised_cells(promised_cells),
      .cfg_ingress_hold           (hold)
  );

`ifdef PTL_TB_FULL_LOOKUP
  // The real parser and FDB behind the unit, with an empty table
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  logic parser_fdb_valid;
  ctx_t parser_fdb_ctx;
  port_t parser_fdb_port;
  parse_t parser_fdb_parse;
  logic fdb_parser_ready;
  reg_rsp_t fdb_reg_rsp;
  logic fdb_init_done;
  logic fdb_learn_drop_queue;
  logic fdb_learn_drop_set;
  logic fdb_parity_error;
  logic fdb_admit_learn_ready;

  ptl_parser u_parser (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_parser_hdr_valid(ingress_parser_hdr_valid),
      .ingress_parser_hdr      (ingress_parser_hdr),
      .parser_ingress_hdr_ready(parser_ingress_hdr_ready),
      .parser_fdb_valid        (parser_fdb_valid),
      .parser_fdb_ctx          (parser_fdb_ctx),
      .parser_fdb_port         (parser_fdb_port),
      .parser_fdb_parse        (parser_fdb_parse),
      .fdb_parser_ready        (fdb_parser_ready),
      .cfg                     (port_cfg)
  );

  ptl_fdb #(
      .TICK_CYCLES(1000)
  ) u_fdb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .parser_fdb_valid        (parser_fdb_valid),
      .parser_fdb_ctx          (parser_fdb_ctx),
      .parser_fdb_port         (parser_fdb_port),
      .parser_fdb_parse        (parser_fdb_parse),
      .fdb_parser_ready        (fdb_parser_ready),
      .fdb_ingress_lookup_valid(fdb_ingress_lookup_valid),
      .fdb_ingress_lookup      (fdb_ingress_lookup),
      .admit_fdb_learn_valid   (1'b0),
      .admit_fdb_learn         ('0),
      .fdb_admit_learn_ready   (fdb_admit_learn_ready),
      .reg_req                 ('0),
      .reg_rsp                 (fdb_reg_rsp),
      .cfg_age_period          (16'd0),
      .fdb_init_done           (fdb_init_done),
      .fdb_learn_drop_queue    (fdb_learn_drop_queue),
      .fdb_learn_drop_set      (fdb_learn_drop_set),
      .fdb_parity_error        (fdb_parity_error)
  );

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].enable = 1'b1;
      port_cfg[p].pvid = vid_t'(p + 1);
      for (int c = 0; c < NUM_CLASSES; c++) port_cfg[p].pcp_to_class[3*c+:3] = class_t'(c);
      port_cfg[p].express_classes = 8'hC0;
    end
  end
`endif

  // Expected frames, built from the words the DUT accepted
  typedef struct {
    byte unsigned data[$];
    in_meta_t meta;
    word_err_e err;
    logic truncated;
    int unsigned cells;
    int unsigned words_in_cell;
    logic overflow;
    longint eof_cycle;
  } frame_t;

  frame_t open_frame[NUM_CTX];
  logic   open_valid[NUM_CTX];
  frame_t expect_q  [NUM_CTX] [$];

  // Buffer model
  typedef enum int {
    CELL_FREE,
    CELL_HELD,
    CELL_WRITTEN
  } cell_state_e;

  cell_state_e cell_state[NUM_CELLS];
  cell_wr_t cell_mem[NUM_CELLS];
  cell_t free_q[$];
  int unsigned held_cells;

  // Port sources
  typedef struct {
    xword_t words[$];
    logic   express;
  } src_frame_t;

  src_frame_t src_q[NUM_PORTS][2][$];
  xword_t port_fifo[NUM_PORTS][$];
  int unsigned credit[NUM_PORTS];
  int unsigned gap[NUM_PORTS];
  int unsigned max_fill[NUM_PORTS];
  longint frames_sent[NUM_PORTS];
  longint frames_committed[NUM_PORTS];
  int unsigned truncated_commits;
  int unsigned error_commits;
  int unsigned no_space_commits;
  int unsigned start_cuts;
  int pool_floor;
  int pool_lowest;
  logic keep_committed;
  cell_t kept_q[$];

  // Lookup model
  hdr_req_t lookup_pipe[$];
  int unsigned lookup_age[$];

  longint cycle;
  int errors;
  int unsigned cellwr_stall_pct;
  int unsigned commit_stall_pct;
  int unsigned hdr_stall_pct;
  logic cellwr_hold;
  logic traffic_on;
  logic sources_hold;
  logic fifo_check;
  logic tail_unknown;
  int unsigned writes_after_release;
  int unsigned express_after_release;
  logic watch_express;
  longint express_eof_cycle;
  int express_latency;
  logic commit_hold;
  logic order_check;
  logic order_first;
  int order_last[4];
  int unsigned order_checked;

  // Commit wait model. A context requests a commit once its oldest frame
  // has ended, has its lookup result and has its last cell written, all
  // counted at the unit's ports. A last cell is matched to its context by the
  // frame's first eight bytes, so the model takes frames of one cell only.
  logic wait_model;
  int unsigned ended_count[NUM_CTX];
  int unsigned lookup_count[NUM_CTX];
  int unsigned written_count[NUM_CTX];
  int unsigned picked_count[NUM_CTX];
  logic [63:0] unwritten_q[NUM_CTX][$];
  logic pick_ready[NUM_CTX];
  logic commit_out_free;
  int unsigned waited_link[NUM_CTX];
  int unsigned waited_all[NUM_CTX];
  int unsigned longest_link[NUM_CTX];
  int unsigned longest_all[NUM_CTX];
  int unsigned wait_bound[NUM_CTX];
  int unsigned uplink_run;
  int unsigned longest_uplink_run;
  int unsigned wait_picks;

  // Admission reports and the commit gate. A frame of a preemptable link
  // context or the host counts against the gate from its load into the
  // commit output until the report that admission has passed it.
  longint done_q[$];
  logic done_hold;
  int unsigned done_extra;
  int unsigned flight_q[$];
  int unsigned ahead_model;
  int unsigned gated_peak;
  logic [3:0] load_due;
  logic [3:0] load_overdue;
  logic commit_loaded;
  logic [3:0] pick_open;
  logic [3:0] pick_open_prev;
  logic [3:0] order_open_q[$];
  logic [3:0] taken_open;
  int unsigned ctx_commits[NUM_CTX];

  function automatic logic ctx_is_uplink_or_host(input int ctx);
    return ctx >= UPLINK_CTX_BASE;
  endfunction

  function automatic int ctx_of(input int port, input logic express);
    if (port < NUM_LINKS) return express ? 2 * port : 2 * port + 1;
    return port - UPLINK_PORT_BASE + UPLINK_CTX_BASE;
  endfunction

  function automatic int port_of(input int ctx);
    if (ctx < UPLINK_CTX_BASE) return ctx / 2;
    return ctx - UPLINK_CTX_BASE + UPLINK_PORT_BASE;
  endfunction

  // Commit pick levels: uplinks, express frames, preemptable links, other
  // host frames. A host frame is express by its class, as the lookup model
  // decides, and skip passes over a host frame already in the commit output.
  function automatic logic host_express(input int skip);
    logic [7:0] tci_high;
    class_t tclass;
    if (expect_q[HOST_CTX].size() <= skip) return 1'b0;
    tci_high = (expect_q[HOST_CTX][skip].data.size() > 14) ? expect_q[HOST_CTX][skip].data[14] : '0;
    tclass = expect_q[HOST_CTX][skip].meta.class_valid ? expect_q[HOST_CTX][skip].meta.tclass :
        tci_high[7:5];
    return tclass >= 3'd6;
  endfunction

  function automatic int commit_level(input int ctx, input int skip = 0);
    if (ctx == HOST_CTX) return host_express(skip) ? 1 : 3;
    if (ctx >= UPLINK_CTX_BASE) return 0;
    return (ctx % 2 == 0) ? 1 : 2;
  endfunction

  function automatic logic ctx_gated(input int ctx, input int skip = 0);
    return commit_level(ctx, skip) >= 2;
  endfunction

  // Destinations of a commit, its input port left out, as the gate counts them
  function automatic int unsigned commit_copies(input commit_t commit);
    port_mask_t dest;
    dest = commit.meta.directed ? port_mask_t'(commit.meta.dest_mask) : commit.fdb.dest_mask;
    dest[port_of(int'(commit.ctx))] = 1'b0;
    return (dest == '0) ? 1 : $countones(dest);
  endfunction

  // Reference lookup: a fixed function of the header, so a commit shows
  // which header its lookup came from
  function automatic lookup_rsp_t model_lookup(input int ctx, input logic [255:0] header,
                                               input logic class_valid, input class_t tclass);
    lookup_rsp_t rsp;
    logic [31:0][7:0] b;
    b = header;
    rsp = '0;
    rsp.ctx = ctx_t'(ctx);
    rsp.parse.da = {b[0], b[1], b[2], b[3], b[4], b[5]};
    rsp.parse.sa = {b[6], b[7], b[8], b[9], b[10], b[11]};
    rsp.parse.ethertype = {b[12], b[13]};
    rsp.parse.pcp = b[14][7:5];
    rsp.parse.vid = {b[14][3:0], b[15]};
    rsp.parse.tclass = class_valid ? tclass : b[14][7:5];
    rsp.parse.express = ctx_is_uplink_or_host(ctx) && (rsp.parse.tclass >= 3'd6);
    rsp.fdb.dest_mask = port_mask_t'({b[31], b[30]} ^ {b[16], b[17]});
    rsp.fdb.hit = b[20][0];
    rsp.fdb.flood = !b[20][0];
    rsp.fdb.stream = stream_t'({b[21], b[22]});
    rsp.fdb.stream_valid = b[23][1];
    rsp.fdb.vlan_member = b[24][2];
    return rsp;
  endfunction

`ifdef PTL_TB_FULL_LOOKUP
  // Reference decode of the header and the result of an empty table
  function automatic lookup_rsp_t full_lookup(input int ctx, input logic [255:0] header,
                                              input logic class_valid, input class_t tclass);
    lookup_rsp_t rsp;
    byte unsigned b[32];
    int unsigned tci;
    int port;
    port = port_of(ctx);
    for (int i = 0; i < 32; i++) b[i] = header[8*i+:8];
    rsp = '0;
    rsp.ctx = ctx_t'(ctx);
    for (int i = 0; i < 6; i++) begin
      rsp.parse.da = (rsp.parse.da << 8) | 48'(b[i]);
      rsp.parse.sa = (rsp.parse.sa << 8) | 48'(b[6+i]);
    end
    tci = (b[14] << 8) | b[15];
    if (b[12] == 8'h81 && b[13] == 8'h00) begin
      rsp.parse.vlan_tagged = 1'b1;
      rsp.parse.pcp = 3'(tci >> 13);
      rsp.parse.vid = ((tci & 'hFFF) == 0) ? vid_t'(port + 1) : vid_t'(tci & 'hFFF);
      rsp.parse.ethertype = 16'((b[16] << 8) | b[17]);
    end else begin
      rsp.parse.vid = vid_t'(port + 1);
      rsp.parse.ethertype = 16'((b[12] << 8) | b[13]);
    end
    rsp.parse.tclass = class_valid ? tclass : rsp.parse.pcp;
    rsp.parse.express = rsp.parse.tclass >= 3'd6;
    rsp.parse.da_multicast = b[0] & 1;
    rsp.parse.da_broadcast = (rsp.parse.da == '1);
    rsp.fdb.flood = 1'b1;
    rsp.fdb.dest_mask = ~(port_mask_t'(1) << port);
    rsp.fdb.vlan_member = 1'b1;
    return rsp;
  endfunction
`endif

  function automatic logic [255:0] header_of(input frame_t frame);
    logic [255:0] header;
    header = '0;
    for (int i = 0; i < 32 && i < frame.data.size(); i++) header[8*i+:8] = frame.data[i];
    return header;
  endfunction

  // Frame source
  task automatic make_frame(input int port, input logic express, input int unsigned len,
                            input logic bad, input int unsigned tclass_hint);
    src_frame_t frame;
    xword_t word;
    in_meta_t meta;
    int unsigned nwords;
    byte unsigned bytes[];
    bytes = new[len];
    for (int i = 0; i < len; i++) bytes[i] = byte'($urandom);
    // Tag control byte carries the class hint for uplink and host frames
    if (len > 14) bytes[14] = {3'(tclass_hint), bytes[14][4:0]};
    if (len > 14 && port >= NUM_LINKS && $urandom_range(1)) begin
      bytes[12] = 8'h81;
      bytes[13] = 8'h00;
    end
    meta = in_meta_t'({$urandom, $urandom});
    meta.class_valid = (port < NUM_LINKS) ? 1'b1 : 1'b0;
    meta.tclass = class_t'(tclass_hint);
    word = '0;
    word.sof = 1'b1;
    word.express = express;
    word.data = 64'(meta);
    frame.words.push_back(word);
    nwords = (len + 7) / 8;
    for (int w = 0; w < nwords; w++) begin
      word = '0;
      word.express = express;
      for (int k = 0; k < 8; k++) begin
        if (8 * w + k < len) word.data[8*k+:8] = bytes[8*w+k];
        else if (tail_unknown && !bad) word.data[8*k+:8] = 'x;
      end
      if (w == nwords - 1 && !bad) begin
        word.eof   = 1'b1;
        word.bytes = 3'(len - 8 * w);
      end
      frame.words.push_back(word);
    end
    if (bad) begin
      word = '0;
      word.express = express;
      word.eof = 1'b1;
      word.err = WERR_CRC;
      word.data = 64'hDEAD_BEEF_DEAD_BEEF;
      frame.words.push_back(word);
    end
    frame.express = express;
    src_q[port][express?0 : 1].push_back(frame);
  endtask

  function automatic int unsigned rate_of(input int port);
    if (port < NUM_LINKS) return LINK_RATE;
    if (port < HOST_PORT) return UPLINK_RATE;
    return HOST_RATE;
  endfunction

  // Word pacing at the wire rate into the port FIFO
  task automatic pace_port(input int port);
    int kind;
    xword_t word;
    int unsigned need;
    credit[port] += rate_of(port);
    if (credit[port] > 64 * 1024) credit[port] = 64 * 1024;
    if (gap[port] > 0) begin
      if (credit[port] >= 1024) begin
        credit[port] -= 1024;
        gap[port]--;
      end
      return;
    end
    // Express words cut in between preemptable words, and an express frame
    // runs to its end once started
    if (src_q[port][0].size() > 0) kind = 0;
    else if (src_q[port][1].size() > 0) kind = 1;
    else return;
    // The host port and, under stress, every port hold back instead of overflowing
    if ((port == HOST_PORT || sources_hold) && port_fifo[port].size() >= PORT_FIFO_DEPTH) return;
    word = src_q[port][kind][0].words[0];
    need = word.sof ? 0 : (word.eof && word.bytes != 0) ? 1024 * word.bytes : 8192;
    if (credit[port] < need) return;
    credit[port] -= need;
    if (port_fifo[port].size() >= PORT_FIFO_DEPTH) begin
      $error("port %0d FIFO overflow", port);
      errors++;
    end
    port_fifo[port].push_back(word);
    void'(src_q[port][kind][0].words.pop_front());
    if (src_q[port][kind][0].words.size() == 0) begin
      void'(src_q[port][kind].pop_front());
      gap[port] = (port < NUM_LINKS) ? LINK_GAP : (port < HOST_PORT) ? UPLINK_GAP : 0;
    end
  endtask

  // Monitor of accepted words
  task automatic finish_frame(input int ctx, input logic truncated, input word_err_e err);
    frame_t frame;
    frame = open_frame[ctx];
    frame.truncated = frame.overflow || truncated;
    frame.err = err;
    // The end always closes the cell being filled, even an empty one
    frame.cells = frame.cells + 1;
    frame.eof_cycle = cycle;
    if (wait_model) begin
      logic [63:0] prefix;
      prefix = '0;
      for (int i = 0; i < 8 && i < frame.data.size(); i++) prefix[8*i+:8] = frame.data[i];
      ended_count[ctx]++;
      unwritten_q[ctx].push_back(prefix);
    end
    expect_q[ctx].push_back(frame);
    open_valid[ctx] = 1'b0;
  endtask

  task automatic monitor_word(input int port, input xword_t word);
    int   ctx;
    logic has_data;
    ctx = ctx_of(port, word.express);
    if (word.sof) begin
      if (open_valid[ctx]) finish_frame(ctx, 1'b1, WERR_NONE);
      open_frame[ctx].data.delete();
      open_frame[ctx].meta = in_meta_t'(word.data);
      open_frame[ctx].err = WERR_NONE;
      open_frame[ctx].truncated = 1'b0;
      open_frame[ctx].cells = 0;
      open_frame[ctx].words_in_cell = 0;
      open_frame[ctx].overflow = 1'b0;
      open_frame[ctx].eof_cycle = 0;
      open_valid[ctx] = 1'b1;
      frames_sent[port]++;
      return;
    end
    if (!open_valid[ctx]) return;
    has_data = !(word.eof && word.err != WERR_NONE);
    if (open_frame[ctx].cells == MAX_CELLS && has_data) begin
      open_frame[ctx].overflow = 1'b1;
      has_data = 1'b0;
    end
    if (has_data) begin
      int unsigned nbytes;
      nbytes = (word.eof && word.bytes != 0) ? word.bytes : 8;
      for (int k = 0; k < nbytes; k++) open_frame[ctx].data.push_back(word.data[8*k+:8]);
      open_frame[ctx].words_in_cell++;
      if (open_frame[ctx].words_in_cell == 8 && !word.eof) begin
        open_frame[ctx].cells++;
        open_frame[ctx].words_in_cell = 0;
      end
    end
    if (word.eof) begin
      if (ctx < UPLINK_CTX_BASE && ctx % 2 == 0 && watch_express) express_eof_cycle = cycle;
      finish_frame(ctx, 1'b0, word.err);
    end
  endtask

  // Commit check against the expected frame and the written cells
  task automatic check_commit(input commit_t commit);
    frame_t frame;
    lookup_rsp_t expect_rsp;
    cell_t cell_index;
    int ctx;
    ctx = int'(commit.ctx);
    if (expect_q[ctx].size() == 0) begin
      $error("commit on ctx %0d with no frame expected", ctx);
      errors++;
      return;
    end
    frame = expect_q[ctx].pop_front();
    frames_committed[port_of(ctx)]++;
    // A frame cut for space keeps the words up to the last slot of its last
    // cell, and only frames without credit off the host are cut
    if (commit.err == WERR_NO_SPACE) begin
      no_space_commits++;
      if (port_of(ctx) == HOST_PORT ||
          (ctx < UPLINK_CTX_BASE && hold[port_of(ctx)][frame.meta.tclass])) begin
        $error("ctx %0d frame of class %0d cut for space", ctx, frame.meta.tclass);
        errors++;
      end
      if ((commit.cells == '0) ? (commit.len != '0) :
          (int'(commit.len) != 64 * (int'(commit.cells) - 1) + 56 ||
           int'(commit.len) >= frame.data.size())) begin
        $error("ctx %0d cut frame of %0d bytes with %0d cells, %0d sent", ctx, commit.len,
               commit.cells, frame.data.size());
        errors++;
      end else begin
        if (commit.cells == '0) begin
          frame.data.delete();
          start_cuts++;
        end else begin
          frame.data = frame.data[0:int'(commit.len)-1];
        end
        frame.cells = int'(commit.cells);
        frame.err = WERR_NO_SPACE;
      end
    end
    if (commit.truncated) truncated_commits++;
    if (commit.err != WERR_NONE) error_commits++;
    if (commit.in_port != port_t'(port_of(ctx))) begin
      $error("ctx %0d commit port %0d", ctx, commit.in_port);
      errors++;
    end
    if (commit.len != len_t'(frame.data.size()) || commit.err != frame.err ||
        commit.truncated != frame.truncated || commit.cells != CELL_CNT_W'(frame.cells) ||
        commit.meta != frame.meta) begin
      $error("ctx %0d commit len %0d/%0d err %0d/%0d trunc %0d/%0d cells %0d/%0d meta %0d", ctx,
             commit.len, frame.data.size(), commit.err, frame.err, commit.truncated,
             frame.truncated, commit.cells, frame.cells, commit.meta == frame.meta);
      errors++;
    end
`ifdef PTL_TB_FULL_LOOKUP
    expect_rsp = full_lookup(ctx, header_of(frame), frame.meta.class_valid, frame.meta.tclass);
`else
    expect_rsp = model_lookup(ctx, header_of(frame), frame.meta.class_valid, frame.meta.tclass);
`endif
    if (commit.parse !== expect_rsp.parse || commit.fdb !== expect_rsp.fdb) begin
      $error("ctx %0d commit carries the wrong lookup result", ctx);
      errors++;
    end
    cell_index = commit.head;
    for (int i = 0; i < int'(commit.cells); i++) begin
      if (cell_state[cell_index] != CELL_WRITTEN) begin
        $error("ctx %0d cell %0d of frame not written before commit", ctx, i);
        errors++;
        break;
      end
      if (cell_mem[cell_index].first != (i == 0) || cell_mem[cell_index].last != (i == commit.cells - 1) ||
          cell_mem[cell_index].head != commit.head || cell_mem[cell_index].gen != commit.gen) begin
        $error("ctx %0d cell_index %0d tags first %0d last %0d head %0d gen %0d", ctx, i,
               cell_mem[cell_index].first, cell_mem[cell_index].last, cell_mem[cell_index].head,
               cell_mem[cell_index].gen);
        errors++;
      end
      for (int k = 0; k < 64; k++) begin
        if (64 * i + k < frame.data.size() &&
            cell_mem[cell_index].data[8*k+:8] !== frame.data[64*i+k]) begin
          $error("ctx %0d byte %0d differs", ctx, 64 * i + k);
          errors++;
          break;
        end
      end
      if (keep_committed) begin
        kept_q.push_back(cell_index);
      end else begin
        cell_state[cell_index] = CELL_FREE;
        free_q.push_back(cell_index);
      end
      cell_index = cell_mem[cell_index].next;
    end
    if (watch_express && ctx < UPLINK_CTX_BASE && ctx % 2 == 0) begin
      express_latency = int'(cycle - frame.eof_cycle);
      watch_express   = 1'b0;
    end
  endtask

  // Commit order while every frame of a round waits. The highest level with a
  // frame waiting must win, and within it the next member after the one the
  // level served last. The commit that reached the output register first
  // during the hold is taken as found.
  task automatic check_commit_order(input int ctx, input logic [3:0] open);
    int level;
    int expect_level;
    int expect_ctx;
    int next;
    level = commit_level(ctx);
    if (order_first) begin
      order_first = 1'b0;
      order_last[level] = ctx;
      return;
    end
    order_checked++;
    expect_level = 4;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (expect_q[c].size() > 0 && open[commit_level(c)] && commit_level(c) < expect_level)
        expect_level = commit_level(c);
    end
    if (level != expect_level) begin
      $error("ctx %0d committed at level %0d while level %0d waits (open %b, express %b)", ctx,
             level, expect_level, open, ingress_admit_commit.parse.express);
      errors++;
    end else if (order_last[level] >= 0) begin
      expect_ctx = -1;
      for (int k = 1; k <= NUM_CTX && expect_ctx < 0; k++) begin
        next = (order_last[level] + k) % NUM_CTX;
        if (commit_level(next) == level && expect_q[next].size() > 0) expect_ctx = next;
      end
      if (ctx != expect_ctx) begin
        $error("ctx %0d committed at level %0d after ctx %0d, expected ctx %0d", ctx, level,
               order_last[level], expect_ctx);
        errors++;
      end
    end
    order_last[level] = ctx;
  endtask

  // A commit that reached the output register at the last edge was picked
  // from the requests of the edge before, which pick_ready holds
  task automatic note_commit_pick();
    int ctx;
    if (commit_loaded) begin
      ctx = int'(ingress_admit_commit.ctx);
      wait_picks++;
      if (!pick_ready[ctx]) begin
        $error("ctx %0d picked for commit before its frame was ready", ctx);
        errors++;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (c == ctx || !pick_ready[c]) continue;
        if (commit_level(c) == 0 && commit_level(ctx) != 0) begin
          $error("ctx %0d picked at level %0d while uplink ctx %0d waited", ctx,
                 commit_level(ctx), c);
          errors++;
        end
        waited_all[c]++;
        if (commit_level(ctx) != 0) waited_link[c]++;
      end
      if (waited_link[ctx] > longest_link[ctx]) longest_link[ctx] = waited_link[ctx];
      if (waited_all[ctx] > longest_all[ctx]) longest_all[ctx] = waited_all[ctx];
      if (wait_bound[ctx] > 0 && waited_link[ctx] > wait_bound[ctx]) begin
        $error("ctx %0d waited through %0d commits below the uplinks, bound %0d", ctx,
               waited_link[ctx], wait_bound[ctx]);
        errors++;
      end
      waited_link[ctx] = 0;
      waited_all[ctx] = 0;
      picked_count[ctx]++;
      if (commit_level(ctx) == 0) begin
        uplink_run++;
        if (uplink_run > longest_uplink_run) longest_uplink_run = uplink_run;
      end else begin
        uplink_run = 0;
      end
    end else if (commit_out_free) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pick_ready[c] && pick_open_prev[commit_level(
                c, (ingress_admit_commit_valid && int'(ingress_admit_commit.ctx) == c) ? 1 : 0
            )]) begin
          $error("no commit picked while ctx %0d was ready", c);
          errors++;
        end
      end
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      pick_ready[c] = ended_count[c] > picked_count[c] && lookup_count[c] > picked_count[c] &&
          written_count[c] > picked_count[c];
    end
  endtask

  // Frames loaded into the commit output at the last edge. A frame of a
  // waiting level that is not due finds no copies ahead, or at most
  // COMMIT_COPIES with its own, passed by one frame's copies at most.
  task automatic note_commit_load();
    int unsigned copies;
    int level;
    commit_loaded = commit_out_free && ingress_admit_commit_valid;
    if (commit_loaded) begin
      copies = commit_copies(ingress_admit_commit);
      level = commit_level(int'(ingress_admit_commit.ctx));
      if (level >= 2 && ingress_admit_commit.parse.express) level = 1;
      if (level >= 2 && !load_overdue[level] && ahead_model != 0 &&
          ahead_model + copies > (load_due[level] ? DUE_COPIES : COMMIT_COPIES) + MAX_COPIES)
      begin
        $error("ctx %0d committed %0d copies behind %0d (unit %0d hold %b due %b)",
               int'(ingress_admit_commit.ctx), copies, ahead_model, dut.ahead_copies,
               dut.commit_hold, load_due);
        errors++;
      end
      if (level >= 2 && ahead_model > gated_peak) gated_peak = ahead_model;
      flight_q.push_back(copies);
      ahead_model += copies;
      order_open_q.push_back(pick_open);
    end
    // The hold of each level comes from the unit's own registers. The copy
    // bound it keeps is checked at every commit against the model.
    load_due       = dut.u_commit_pick.level_due;
    load_overdue   = dut.u_commit_pick.level_overdue;
    pick_open_prev = pick_open;
    pick_open      = ~dut.commit_hold | (dut.u_commit_pick.level_due & ~dut.commit_hold_due) |
        dut.u_commit_pick.level_overdue;
  endtask

  // Reports of admission, taken by the unit at this edge, and the next one
  task automatic note_frame_done();
    if (admit_ingress_frame_done) begin
      if (flight_q.size() == 0) begin
        $error("frame done with no frame in flight");
        errors++;
      end else begin
        ahead_model -= flight_q.pop_front();
      end
    end
    admit_ingress_frame_done <= 1'b0;
    if (!done_hold && done_q.size() > 0 && done_q[0] <= cycle) begin
      void'(done_q.pop_front());
      admit_ingress_frame_done <= 1'b1;
    end
  endtask

  // Each context writes the last cells of its frames in order
  task automatic note_last_write(input cell_wr_t cellwr);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (unwritten_q[c].size() > 0 && unwritten_q[c][0] == cellwr.data[63:0]) begin
        void'(unwritten_q[c].pop_front());
        written_count[c]++;
        return;
      end
    end
    $error("last cell %0d matches no ended frame", cellwr.idx);
    errors++;
  endtask

  // Synchronous models
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      done_q.delete();
      flight_q.delete();
      order_open_q.delete();
      ahead_model = 0;
      load_due = '0;
      load_overdue = '0;
      pick_open = '1;
      commit_out_free = 1'b0;
      admit_ingress_frame_done <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      note_commit_load();
      if (wait_model) begin
        note_commit_pick();
        if (fdb_ingress_lookup_valid) lookup_count[int'(fdb_ingress_lookup.ctx)]++;
      end
      note_frame_done();
      commit_out_free = !ingress_admit_commit_valid || admit_ingress_commit_ready;

      // Port words
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (xing_ingress_valid[p] && ingress_xing_ready[p]) begin
          monitor_word(p, xing_ingress_word[p]);
          void'(port_fifo[p].pop_front());
        end
        if (traffic_on && xing_ingress_port_up[p]) pace_port(p);
        if (port_fifo[p].size() > max_fill[p]) max_fill[p] = port_fifo[p].size();
        if (fifo_check && p < HOST_PORT && port_fifo[p].size() > NET_FIFO_LIMIT) begin
          $error("port %0d FIFO above %0d words", p, NET_FIFO_LIMIT);
          errors++;
        end
        xing_ingress_valid[p] <= xing_ingress_port_up[p] && (port_fifo[p].size() > 0);
        xing_ingress_word[p]  <= (port_fifo[p].size() > 0) ? port_fifo[p][0] : '0;
      end

      // Unpromised pool seen by the unit, one cycle behind the pops
      if (int'(free_cells) - int'(promised_cells) < pool_lowest) begin
        pool_lowest = int'(free_cells) - int'(promised_cells);
      end
      if (int'(free_cells) - int'(promised_cells) < pool_floor) begin
        $error("%0d cells unpromised, floor %0d", int'(free_cells) - int'(promised_cells),
               pool_floor);
        errors++;
      end

      // Free cells
      if (bufmgr_ingress_cell_valid && ingress_bufmgr_cell_pop) begin
        cell_t cell_index;
        cell_index = free_q.pop_front();
        if (cell_state[cell_index] != CELL_FREE) begin
          $error("popped cell_index %0d not free", cell_index);
          errors++;
        end
        cell_state[cell_index] = CELL_HELD;
        held_cells++;
      end
      if (ingress_bufmgr_cell_pop && !bufmgr_ingress_cell_valid) begin
        $error("pop without a free cell_index");
        errors++;
      end

      // Returned cells
      if (ingress_bufmgr_spare_valid && bufmgr_ingress_spare_ready) begin
        if (cell_state[ingress_bufmgr_spare] != CELL_HELD) begin
          $error("returned cell_index %0d not held", ingress_bufmgr_spare);
          errors++;
        end
        cell_state[ingress_bufmgr_spare] = CELL_FREE;
        free_q.push_back(ingress_bufmgr_spare);
        held_cells--;
      end

      // Cell writes
      if (ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready) begin
        cell_t idx;
        idx = ingress_bufmgr_cellwr.idx;
        if (cell_state[idx] != CELL_HELD) begin
          $error("write to cell_index %0d not held", idx);
          errors++;
        end
        if (!ingress_bufmgr_cellwr.last && cell_state[ingress_bufmgr_cellwr.next] != CELL_HELD) begin
          $error("next cell_index %0d of cell_index %0d not held", ingress_bufmgr_cellwr.next, idx);
          errors++;
        end
        // The whole cell is stored under SECDED, bytes past the frame's end included
        if ($isunknown(ingress_bufmgr_cellwr)) begin
          $error("cell_index %0d written with unknown bits", idx);
          errors++;
        end
        if (wait_model && ingress_bufmgr_cellwr.last) note_last_write(ingress_bufmgr_cellwr);
        cell_state[idx] = CELL_WRITTEN;
        cell_mem[idx]   = ingress_bufmgr_cellwr;
        held_cells--;
        if (watch_express && !cellwr_hold && writes_after_release < 3) begin
          writes_after_release++;
          if (ingress_bufmgr_cellwr.express) express_after_release++;
        end
      end
      bufmgr_ingress_cellwr_ready <= !cellwr_hold && cycle[0] && ($urandom_range(
          99
      ) >= cellwr_stall_pct);
      bufmgr_ingress_spare_ready <= $urandom_range(3) != 0;

`ifndef PTL_TB_FULL_LOOKUP
      // Lookups
      if (ingress_parser_hdr_valid && parser_ingress_hdr_ready) begin
        if ($isunknown(ingress_parser_hdr)) begin
          $error("ctx %0d header request with unknown bits", ingress_parser_hdr.ctx);
          errors++;
        end
        lookup_pipe.push_back(ingress_parser_hdr);
        lookup_age.push_back(0);
      end
      fdb_ingress_lookup_valid <= 1'b0;
      for (int i = 0; i < lookup_age.size(); i++) lookup_age[i]++;
      if (lookup_age.size() > 0 && lookup_age[0] >= LOOKUP_DELAY) begin
        hdr_req_t req;
        req = lookup_pipe.pop_front();
        void'(lookup_age.pop_front());
        fdb_ingress_lookup_valid <= 1'b1;
        fdb_ingress_lookup <= model_lookup(int'(req.ctx), req.header, req.class_valid, req.tclass);
      end
      parser_ingress_hdr_ready <= $urandom_range(99) >= hdr_stall_pct;
`endif

      // Commits
      if (ingress_admit_commit_valid && admit_ingress_commit_ready) begin
        taken_open = (order_open_q.size() > 0) ? order_open_q.pop_front() : '1;
        if (order_check) check_commit_order(int'(ingress_admit_commit.ctx), taken_open);
        check_commit(ingress_admit_commit);
        ctx_commits[int'(ingress_admit_commit.ctx)]++;
        done_q.push_back(cycle + DONE_DELAY + $urandom_range(done_extra));
      end
      admit_ingress_commit_ready <= !commit_hold && (done_q.size() < FLIGHT_FRAMES - 1) &&
          ($urandom_range(99) >= commit_stall_pct);

      free_cells <= (CELL_W + 1)'(free_q.size());
    end
  end

  // Free-list front follows pops in the same edge
  always @(negedge clk) begin
    if (rst_n) begin
      bufmgr_ingress_cell_valid <= free_q.size() > 0;
      bufmgr_ingress_cell <= (free_q.size() > 0) ? free_q[0] : '0;
    end
  end

  // Test steps
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      logic busy;
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_fifo[p].size() > 0 || src_q[p][0].size() > 0 || src_q[p][1].size() > 0) busy = 1;
      end
      for (int c = 0; c < NUM_CTX; c++) if (expect_q[c].size() > 0 || open_valid[c]) busy = 1;
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $error("traffic did not drain");
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_fifo[p].size() > 0 || src_q[p][0].size() > 0 || src_q[p][1].size() > 0)
          $display("port %0d: %0d words waiting", p, port_fifo[p].size());
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (expect_q[c].size() > 0 || open_valid[c])
          $display("ctx %0d: %0d frames expected, open %0d", c, expect_q[c].size(), open_valid[c]);
      end
      errors++;
    end
  endtask

  task automatic random_frames(input int per_ctx, input int max_len);
    for (int n = 0; n < per_ctx; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned len;
        len = $urandom_range(max_len, 1);
        make_frame(p, 1'b0, len, $urandom_range(15) == 0, $urandom_range(7));
        if (p < NUM_LINKS) make_frame(p, 1'b1, $urandom_range(max_len, 1), 1'b0, 7);
      end
    end
  endtask

  // First frames after reset into buffers never filled before: a runt shorter
  // than the parsed header, frames whose short last cell lands in a fresh
  // buffer, and a short frame ended by an error word. Bytes past the end of
  // each end word are left unknown.
  task automatic test_short_tail();
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    tail_unknown = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 1'b0, $urandom_range(17, 1), 1'b0, 3);
      if (p < NUM_LINKS) make_frame(p, 1'b1, $urandom_range(120, 65), 1'b0, 7);
    end
    drain(200000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_frame(p, 1'b0, $urandom_range(120, 65), 1'b0, 1);
      if (p < NUM_LINKS) make_frame(p, 1'b1, $urandom_range(40, 20), 1'b1, 7);
    end
    drain(200000);
    tail_unknown = 1'b0;
  endtask

  task automatic test_random();
    cellwr_stall_pct = 20;
    commit_stall_pct = 20;
    hdr_stall_pct = 20;
    random_frames(12, 200);
    drain(200000);
  endtask

  // Heavy backpressure everywhere, frames of every size
  task automatic test_stress();
    cellwr_stall_pct = 60;
    commit_stall_pct = 60;
    hdr_stall_pct = 60;
    sources_hold = 1'b1;
    random_frames(5, 1600);
    drain(400000);
    sources_hold = 1'b0;
  endtask

  task automatic test_line_rate();
    fifo_check = 1'b1;
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    for (int n = 0; n < 40; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        make_frame(p, (p < NUM_LINKS) && (n % 4 == 0), 65, 1'b0, (n % 8));
      end
    end
    drain(200000);
    fifo_check = 1'b0;
    for (int p = 0; p < HOST_PORT; p++) begin
      $display("port %0d peak FIFO fill %0d words", p, max_fill[p]);
    end
  endtask

  task automatic test_express();
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    // Preemptable traffic everywhere, then an express frame on link 2
    // while the cell_index write port is held
    for (int p = 0; p < NUM_PORTS; p++) make_frame(p, 1'b0, 600, 1'b0, 1);
    wait_cycles(200);
    cellwr_hold = 1'b1;
    watch_express = 1'b1;
    express_latency = -1;
    writes_after_release = 0;
    express_after_release = 0;
    make_frame(2, 1'b1, 100, 1'b0, 7);
    while (express_eof_cycle == 0) @(posedge clk);
    wait_cycles(3);
    cellwr_hold = 1'b0;
    drain(200000);
    // At most one preemptable cell_index was already loaded when the port closed
    if (express_after_release < 2) begin
      $error("express cells were not written first after the write port opened");
      errors++;
    end
    // Latency on a quiet write port
    watch_express   = 1'b1;
    express_latency = -1;
    for (int p = 0; p < NUM_PORTS; p++) make_frame(p, 1'b0, 300, 1'b0, 1);
    wait_cycles(100);
    make_frame(5, 1'b1, 64, 1'b0, 7);
    drain(200000);
    $display("express eof to commit: %0d cycles", express_latency);
    if (express_latency < 0 || express_latency > 8) begin
      $error("express commit latency %0d cycles", express_latency);
      errors++;
    end
  endtask

  task automatic port_down(input int port);
    xing_ingress_port_up[port] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (port_of(c) == port && open_valid[c]) finish_frame(c, 1'b1, WERR_NONE);
    end
    port_fifo[port].delete();
    for (int k = 0; k < 2; k++) src_q[port][k].delete();
    gap[port] = 0;
  endtask

  // Take a port down for 60 cycles once the given context is well into a frame
  task automatic cut_port(input int port, input int ctx);
    while (!(open_valid[ctx] && open_frame[ctx].data.size() > 100)) @(posedge clk);
    @(negedge clk);
    port_down(port);
    wait_cycles(60);
    @(negedge clk);
    xing_ingress_port_up[port] = 1'b1;
  endtask

  // While the host is held it takes no new cell, so a five-cell host frame
  // cannot complete, and the network ports carry on
  task automatic test_host_hold();
    longint host_before;
    longint link_before;
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    drain(200000);
    admit_ingress_host_hold = 1'b1;
    host_before = frames_committed[HOST_PORT];
    link_before = frames_committed[1];
    for (int n = 0; n < 3; n++) begin
      make_frame(HOST_PORT, 1'b0, 300, 1'b0, 2);
      make_frame(1, 1'b0, 300, 1'b0, 2);
    end
    wait_cycles(5000);
    if (frames_committed[HOST_PORT] != host_before) begin
      $error("%0d host frames committed while the host was held",
             frames_committed[HOST_PORT] - host_before);
      errors++;
    end
    if (frames_committed[1] - link_before != 3) begin
      $error("link 1 committed %0d of 3 frames while the host was held",
             frames_committed[1] - link_before);
      errors++;
    end
    admit_ingress_host_hold = 1'b0;
    drain(200000);
    if (frames_committed[HOST_PORT] - host_before != 3) begin
      $error("%0d of 3 host frames committed after the hold", frames_committed[HOST_PORT] - host_before);
      errors++;
    end
  endtask

  task automatic test_port_down();
    truncated_commits = 0;
    cellwr_stall_pct = 10;
    commit_stall_pct = 10;
    hdr_stall_pct = 10;
    make_frame(8, 1'b0, 1500, 1'b0, 0);
    random_frames(4, 400);
    make_frame(3, 1'b0, 1500, 1'b0, 0);
    cut_port(8, 16);
    cut_port(3, 7);
    random_frames(2, 200);
    drain(200000);
    if (truncated_commits < 2) begin
      $error("%0d frames cut by the port going down", truncated_commits);
      errors++;
    end
  endtask

  task automatic test_oversize();
    truncated_commits = 0;
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    make_frame(10, 1'b0, 2040, 1'b0, 0);
    make_frame(9, 1'b0, 1920, 1'b0, 0);
    make_frame(8, 1'b0, 1921, 1'b1, 0);
    drain(200000);
    if (truncated_commits < 2) begin
      $error("oversize frames were not marked truncated");
      errors++;
    end
  endtask

  // Core reset in mid-traffic: every model starts over with the unit
  task automatic test_reset();
    cellwr_stall_pct = 10;
    commit_stall_pct = 10;
    hdr_stall_pct = 10;
    random_frames(4, 300);
    wait_cycles(500);
    @(negedge clk);
    rst_n = 1'b0;
    bufmgr_ingress_init_done = 1'b0;
    free_q.delete();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_state[c] = CELL_FREE;
      free_q.push_back(cell_t'(c));
    end
    held_cells = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      expect_q[c].delete();
      open_valid[c] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_fifo[p].delete();
      src_q[p][0].delete();
      src_q[p][1].delete();
      gap[p] = 0;
      frames_sent[p] = 0;
      frames_committed[p] = 0;
    end
    lookup_pipe.delete();
    lookup_age.delete();
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    // Words wait at the ports from the first cycle; nothing may be taken
    // before init is done
    random_frames(1, 100);
    wait_cycles(30);
    bufmgr_ingress_init_done = 1'b1;
    random_frames(3, 300);
    drain(200000);
  endtask

  // Unpromised pool. First only frames without credit run into the margin
  // and are cut, then credited frames of link 1 class 2 take the pool below
  // the margin while the host waits and the uplinks are cut or wait.
  task automatic test_pool();
    int unsigned start_cut;
    longint host_before;
    cellwr_stall_pct = 10;
    commit_stall_pct = 10;
    hdr_stall_pct = 10;
    sources_hold = 1'b1;
    drain(200000);

    start_cut = no_space_commits;
    @(negedge clk);
    promised_cells = (CELL_W + 1)'(int'(free_cells) - int'(POOL_CELL_MARGIN) - 6);
    pool_lowest = NUM_CELLS;
    wait_cycles(2);
    pool_floor = POOL_CELL_MARGIN;
    for (int n = 0; n < 3; n++) begin
      make_frame(8, 1'b0, 1500, 1'b0, 1);
      make_frame(9, 1'b0, 1400, 1'b0, 2);
      make_frame(1, 1'b0, 1500, 1'b0, 3);
    end
    drain(200000);
    $display("pool: %0d frames cut at the margin, lowest unpromised %0d", no_space_commits - start_cut,
             pool_lowest);
    if (no_space_commits == start_cut) begin
      $error("no frame was cut at the margin");
      errors++;
    end

    @(negedge clk);
    pool_floor = -NUM_CELLS;
    hold[1][2] = 1'b1;
    promised_cells = (CELL_W + 1)'(int'(free_cells) - 40);
    pool_lowest = NUM_CELLS;
    wait_cycles(2);
    pool_floor = 0;
    host_before = frames_committed[HOST_PORT];
    start_cut = no_space_commits;
    keep_committed = 1'b1;
    for (int n = 0; n < 2; n++) begin
      make_frame(1, 1'b0, 1000, 1'b0, 2);
      make_frame(8, 1'b0, 700, 1'b0, 1);
      make_frame(1, 1'b0, 300, 1'b0, 3);
    end
    make_frame(HOST_PORT, 1'b0, 900, 1'b0, 0);
    wait_cycles(20000);
    if (frames_committed[HOST_PORT] != host_before) begin
      $error("host frame committed below the margin");
      errors++;
    end
    @(negedge clk);
    promised_cells = '0;
    keep_committed = 1'b0;
    while (kept_q.size() > 0) begin
      cell_state[kept_q[0]] = CELL_FREE;
      free_q.push_back(kept_q.pop_front());
    end
    drain(200000);
    $display("pool: %0d frames cut below the margin, %0d of them at their start, lowest unpromised %0d",
             no_space_commits - start_cut, start_cuts, pool_lowest);
    if (start_cuts == 0) begin
      $error("no frame was dropped at its start word");
      errors++;
    end
    if (pool_lowest >= int'(POOL_CELL_MARGIN)) begin
      $error("credited frames never took the pool below the margin");
      errors++;
    end
    pool_floor = -NUM_CELLS;
    hold = '0;
    sources_hold = 1'b0;
  endtask

  // Commit pick order. The commit output is held while frames on a set of
  // contexts with every level present complete, then released. The first
  // round uses every context, later rounds random sets, so each level's
  // pointer carries over from the round before.
  task automatic test_commit_order();
    int unsigned chosen;
    int unsigned waited;
    logic pick[NUM_CTX];
    logic busy;
    int level_member;
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    drain(200000);
    for (int level = 0; level < 4; level++) order_last[level] = -1;
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      commit_hold = 1'b1;
      wait_cycles(2);

      // Contexts of this round, at least one on each level
      for (int c = 0; c < NUM_CTX; c++) pick[c] = (round == 0) || ($urandom_range(99) < 60);
      for (int level = 0; level < 4; level++) begin
        do level_member = $urandom_range(NUM_CTX - 1); while (commit_level(level_member) != level);
        pick[level_member] = 1'b1;
      end
      chosen = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!pick[c]) continue;
        chosen++;
        if (c == HOST_CTX || c >= UPLINK_CTX_BASE) begin
          make_frame(port_of(c), 1'b0, $urandom_range(200, 60), 1'b0, $urandom_range(7));
        end else if (c % 2 == 0) begin
          make_frame(port_of(c), 1'b1, $urandom_range(200, 60), 1'b0, 7);
        end else begin
          make_frame(port_of(c), 1'b0, $urandom_range(200, 60), 1'b0, $urandom_range(5));
        end
      end

      // Every frame taken in, then time for its lookup and last cell write
      waited = 0;
      do begin
        busy = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (port_fifo[p].size() > 0 || src_q[p][0].size() > 0 || src_q[p][1].size() > 0) busy = 1;
        end
        for (int c = 0; c < NUM_CTX; c++) if (open_valid[c]) busy = 1;
        @(posedge clk);
        waited++;
      end while (busy && waited < 20000);
      wait_cycles(1000);
      begin
        int unsigned ended;
        ended = 0;
        for (int c = 0; c < NUM_CTX; c++) ended += expect_q[c].size();
        if (ended != chosen) begin
          $error("round %0d: %0d of %0d frames ended before the release", round, ended, chosen);
          errors++;
        end
      end
      if (!ingress_admit_commit_valid) begin
        $error("round %0d: no commit waiting at the output", round);
        errors++;
      end

      order_checked = 0;
      order_first = 1'b1;
      order_check = 1'b1;
      @(negedge clk);
      commit_hold = 1'b0;
      commit_stall_pct = (round % 2 == 0) ? 0 : 40;
      drain(200000);
      order_check = 1'b0;
      commit_stall_pct = 0;
      $display("commit order round %0d: %0d frames held, %0d picks checked", round, chosen,
               order_checked);
      if (order_checked + 1 != chosen) begin
        $error("round %0d: %0d of %0d commits checked for order", round, order_checked + 1, chosen);
        errors++;
      end
    end
  endtask

  // Commit pick under a long express flood with the commit output throttled.
  // Links 0 to 5 send short express frames back to back, the preemptable
  // contexts of links 6 and 7 and the host always have frames waiting, and
  // the uplinks join in for the second half.
  task automatic test_commit_wait();
    int watched[3];
    int unsigned cycles;
    int unsigned level_picks[4];
    logic done;
    cellwr_stall_pct = 0;
    commit_stall_pct = 85;
    hdr_stall_pct = 0;
    sources_hold = 1'b1;
    drain(200000);

    // Model starts on an idle unit
    @(negedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      ended_count[c] = 0;
      lookup_count[c] = 0;
      written_count[c] = 0;
      picked_count[c] = 0;
      unwritten_q[c].delete();
      pick_ready[c] = 1'b0;
      waited_link[c] = 0;
      waited_all[c] = 0;
      longest_link[c] = 0;
      longest_all[c] = 0;
      wait_bound[c] = 0;
    end
    commit_out_free = 1'b0;
    uplink_run = 0;
    longest_uplink_run = 0;
    wait_picks = 0;
    watched[0] = ctx_of(6, 1'b0);
    watched[1] = ctx_of(7, 1'b0);
    watched[2] = HOST_CTX;

    // Bounds in commits below the uplinks. A waiting level is passed by at
    // most COMMIT_WAIT takes before it is due, COMMIT_OVERDUE more while the
    // copies ahead hold it, and then by each due level above it once. The two
    // preemptable contexts share their level, so each may also wait for one
    // turn of its level to the other.
    wait_bound[watched[0]] = 2 * (COMMIT_WAIT + COMMIT_OVERDUE + 1) + 1;
    wait_bound[watched[1]] = 2 * (COMMIT_WAIT + COMMIT_OVERDUE + 1) + 1;
    wait_bound[watched[2]] = COMMIT_WAIT + COMMIT_OVERDUE + 2;
    wait_model = 1'b1;

    // Uplinks idle, then busy too
    for (int phase = 0; phase < 2; phase++) begin
      for (int n = 0; n < 6; n++) begin
        make_frame(6, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(5));
        make_frame(7, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(5));
        make_frame(HOST_PORT, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(7));
      end
      cycles = 0;
      do begin
        @(negedge clk);
        for (int p = 0; p < 6; p++) begin
          if (src_q[p][0].size() < 2) make_frame(p, 1'b1, $urandom_range(40, 16), 1'b0, 7);
        end
        if (phase == 1) begin
          for (int p = UPLINK_PORT_BASE; p < HOST_PORT; p++) begin
            if (src_q[p][1].size() < 2) begin
              make_frame(p, 1'b0, $urandom_range(64, 40), 1'b0, $urandom_range(7));
            end
          end
        end
        done = 1'b1;
        for (int k = 0; k < 3; k++) if (picked_count[watched[k]] < 6 * (phase + 1)) done = 1'b0;
        cycles++;
      end while (!done && cycles < 30000);
      $display("commit wait phase %0d: %0d cycles of flood, %0d picks", phase, cycles, wait_picks);
      if (!done) begin
        $error("phase %0d: ctx %0d, %0d and %0d committed %0d, %0d and %0d of %0d frames in the flood",
               phase, watched[0], watched[1], watched[2], picked_count[watched[0]],
               picked_count[watched[1]], picked_count[watched[2]], 6 * (phase + 1));
        errors++;
      end
    end
    drain(200000);
    wait_model = 1'b0;

    for (int level = 0; level < 4; level++) level_picks[level] = 0;
    for (int c = 0; c < NUM_CTX; c++) level_picks[commit_level(c)] += picked_count[c];
    $display("commit wait: %0d picks, %0d uplink, %0d express, %0d preemptable, %0d host",
             wait_picks, level_picks[0], level_picks[1], level_picks[2], level_picks[3]);
    for (int k = 0; k < 3; k++) begin
      $display("commit wait: ctx %0d longest wait %0d commits below the uplinks (bound %0d), %0d in all",
               watched[k], longest_link[watched[k]], wait_bound[watched[k]],
               longest_all[watched[k]]);
    end
    $display("commit wait: longest uplink run %0d commits", longest_uplink_run);
    // With longer uplink runs a level above could become due again while
    // the watched one waits, and the bounds above would not hold
    if (longest_uplink_run >= COMMIT_WAIT / 2) begin
      $error("uplinks took %0d commits in a row", longest_uplink_run);
      errors++;
    end
    sources_hold = 1'b0;
    commit_stall_pct = 0;
  endtask

  // Admission reports its frames late. While the reports are held, the
  // preemptable link contexts and the host stop once their copies would pass
  // COMMIT_COPIES, and
  // the express links and uplinks carry on. Then the reports come slowly while
  // the preemptable links keep frames waiting, and the host still gets its
  // turns.
  task automatic test_late_done();
    int unsigned start_commits[NUM_CTX];
    int unsigned host_start;
    int unsigned fast_frames;
    int unsigned waiting_commits;
    int unsigned host_flood_commits;
    int unsigned cycles;
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    sources_hold = 1'b1;
    drain(200000);
    while (done_q.size() > 0 || flight_q.size() > 0) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) start_commits[c] = ctx_commits[c];
    host_start = ctx_commits[HOST_CTX];
    gated_peak = 0;

    // Reports held
    @(negedge clk);
    done_hold = 1'b1;
    for (int p = 0; p < NUM_LINKS; p++) begin
      make_frame(p, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(5));
      make_frame(p, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(5));
    end
    for (int n = 0; n < 4; n++) begin
      make_frame(HOST_PORT, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(5));
    end
    wait_cycles(300);
    fast_frames = 0;
    for (int n = 0; n < 2; n++) begin
      for (int p = 0; p < 3; p++) begin
        make_frame(p, 1'b1, $urandom_range(64, 20), 1'b0, 7);
        fast_frames++;
      end
      for (int p = UPLINK_PORT_BASE; p < HOST_PORT; p++) begin
        make_frame(p, 1'b0, $urandom_range(64, 20), 1'b0, $urandom_range(7));
        fast_frames++;
      end
    end
    wait_cycles(3000);
    waiting_commits = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_gated(c)) waiting_commits += ctx_commits[c] - start_commits[c];
      else fast_frames -= ctx_commits[c] - start_commits[c];
    end
    $display("late done: %0d waiting-level commits with the reports held, %0d fast frames left",
             waiting_commits, fast_frames);
    if (waiting_commits == 0 || waiting_commits >= 2 * NUM_LINKS + 4) begin
      $error("%0d of %0d waiting-level frames committed with the reports held", waiting_commits,
             2 * NUM_LINKS + 4);
      errors++;
    end
    if (fast_frames != 0) begin
      $error("%0d express link and uplink frames held with the waiting levels", fast_frames);
      errors++;
    end

    // Slow reports under a preemptable flood
    for (int c = 0; c < NUM_CTX; c++) start_commits[c] = ctx_commits[c];
    @(negedge clk);
    done_extra = 60;
    done_hold = 1'b0;
    cycles = 0;
    while (ctx_commits[HOST_CTX] - host_start < 4 && cycles < 100000) begin
      @(negedge clk);
      for (int p = 0; p < NUM_LINKS; p++) begin
        if (src_q[p][1].size() < 2) make_frame(p, 1'b0, $urandom_range(64, 20), 1'b0, 1);
      end
      cycles++;
    end
    host_flood_commits = ctx_commits[HOST_CTX] - host_start;
    drain(400000);
    waiting_commits = 0;
    for (int c = 0; c < NUM_CTX; c++)
      if (ctx_gated(c)) waiting_commits += ctx_commits[c] - start_commits[c];
    $display(
        "late done: %0d host frames in %0d cycles of flood, %0d waiting-level commits, peak %0d ahead",
        host_flood_commits, cycles, waiting_commits, gated_peak);
    if (host_flood_commits < 4) begin
      $error("host committed %0d of 4 frames beside the preemptable flood", host_flood_commits);
      errors++;
    end
    for (int p = 0; p < NUM_LINKS; p++) begin
      if (ctx_commits[ctx_of(p, 1'b0)] == start_commits[ctx_of(p, 1'b0)]) begin
        $error("link %0d committed no preemptable frame with slow reports", p);
        errors++;
      end
    end
    done_extra   = 4;
    sources_hold = 1'b0;
  endtask

  task automatic check_all_free();
    // Idle contexts give their cells back after two idle ticks
    wait_cycles(IDLE_TICK + 40);
    if (free_q.size() != NUM_CELLS || held_cells != 0) begin
      $error("%0d cells free, %0d held after idle", free_q.size(), held_cells);
      errors++;
    end
  endtask

  string test_name;

  initial begin
    errors = 0;
    cellwr_hold = 1'b0;
    commit_hold = 1'b0;
    order_check = 1'b0;
    order_first = 1'b0;
    order_checked = 0;
    wait_model = 1'b0;
    commit_out_free = 1'b0;
    commit_loaded = 1'b0;
    done_hold = 1'b0;
    done_extra = 4;
    ahead_model = 0;
    gated_peak = 0;
    load_due = '0;
    load_overdue = '0;
    pick_open = '1;
    for (int c = 0; c < NUM_CTX; c++) ctx_commits[c] = 0;
    for (int level = 0; level < 4; level++) order_last[level] = -1;
    watch_express = 1'b0;
    express_eof_cycle = 0;
    traffic_on = 1'b0;
    fifo_check = 1'b0;
    tail_unknown = 1'b0;
    sources_hold = 1'b0;
    writes_after_release = 0;
    express_after_release = 0;
    held_cells = 0;
    truncated_commits = 0;
    error_commits = 0;
    no_space_commits = 0;
    start_cuts = 0;
    pool_floor = -NUM_CELLS;
    pool_lowest = NUM_CELLS;
    free_cells = '0;
    promised_cells = '0;
    hold = '0;
    keep_committed = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_state[c] = CELL_FREE;
      free_q.push_back(cell_t'(c));
    end
    for (int c = 0; c < NUM_CTX; c++) open_valid[c] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit[p] = 0;
      gap[p] = 0;
      max_fill[p] = 0;
      frames_sent[p] = 0;
      frames_committed[p] = 0;
    end
    xing_ingress_valid = '0;
    xing_ingress_word = '0;
    xing_ingress_port_up = '1;
    bufmgr_ingress_cell_valid = 1'b0;
    bufmgr_ingress_cell = '0;
    bufmgr_ingress_spare_ready = 1'b0;
    bufmgr_ingress_cellwr_ready = 1'b0;
`ifndef PTL_TB_FULL_LOOKUP
    parser_ingress_hdr_ready = 1'b0;
    fdb_ingress_lookup_valid = 1'b0;
    fdb_ingress_lookup = '0;
`endif
    admit_ingress_commit_ready = 1'b0;
    bufmgr_ingress_init_done = 1'b0;
    admit_ingress_host_hold = 1'b0;
    admit_ingress_frame_done = 1'b0;
    cellwr_stall_pct = 0;
    commit_stall_pct = 0;
    hdr_stall_pct = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
`ifdef PTL_TB_FULL_LOOKUP
    test_name = {"lookup_", test_name};
`endif

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
`ifdef PTL_TB_FULL_LOOKUP
    wait (fdb_init_done);
`endif
    bufmgr_ingress_init_done = 1'b1;
    repeat (5) @(posedge clk);
    traffic_on = 1'b1;

    if (test_name == "all" || test_name == "short_tail") test_short_tail();
    if (test_name == "all" || test_name == "random") test_random();
    if (test_name == "all" || test_name == "stress") test_stress();
    if (test_name == "all" || test_name == "line_rate") test_line_rate();
    if (test_name == "all" || test_name == "express") test_express();
    if (test_name == "all" || test_name == "port_down") test_port_down();
    if (test_name == "all" || test_name == "oversize") test_oversize();
    if (test_name == "all" || test_name == "reset") test_reset();
    if (test_name == "all" || test_name == "host_hold") test_host_hold();
    if (test_name == "all" || test_name == "pool") test_pool();
    if (test_name == "all" || test_name == "commit_order") test_commit_order();
    if (test_name == "all" || test_name == "commit_wait") test_commit_wait();
    if (test_name == "all" || test_name == "late_done") test_late_done();
    if (test_name == "lookup_all") begin
      test_short_tail();
      test_random();
      test_stress();
      test_line_rate();
      test_express();
      test_port_down();
      test_oversize();
      test_reset();
      test_host_hold();
      test_pool();
      test_commit_order();
      test_commit_wait();
      test_late_done();
    end
    check_all_free();

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (frames_sent[p] != frames_committed[p]) begin
        $error("port %0d: %0d frames taken, %0d committed", p, frames_sent[p], frames_committed[p]);
        errors++;
      end
    end
    begin
      longint total;
      total = 0;
      for (int p = 0; p < NUM_PORTS; p++) total += frames_committed[p];
      $display("%0d frames committed in %0d cycles", total, cycle);
      if (total == 0) begin
        $error("no frame was committed");
        errors++;
      end
    end
    if (errors == 0) $display("PASS ingress_%s", test_name);
    else $fatal(1, "FAIL ingress_%s with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
