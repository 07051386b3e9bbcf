// One ingress context: cell staging, frame records and the cells held ahead.
//
// Words are packed into two cell buffers used as a two-entry queue toward the
// cell write, so a context keeps receiving while its last cell waits for a write
// slot. Two frame records let a frame wait for its lookup, last cell write and
// commit while the next frame arrives. The context holds the cell it fills next
// and, while a frame is open, that cell's successor, so every cell leaves with
// its next pointer. A frame without credit that needs a cell while the pool is
// closed to it is cut and discarded, except on the host, which waits.
module ptl_ingress_ctx
  import ptl_pkg::*;
#(
    parameter int unsigned CTX = 0,
    parameter int unsigned MAX_CELLS = 30,
    parameter int unsigned IDLE_CYCLES = 320
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic port_up,

    input logic [NUM_CLASSES-1:0] hold_classes,
    input logic                   pool_open,

    input  logic   word_valid,
    // The express flag was already used to steer the word here
    /* verilator lint_off UNUSEDSIGNAL */
    input  xword_t word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   word_ready,

    output logic  alloc_req,
    output logic  alloc_credited,
    input  logic  alloc_grant,
    input  cell_t alloc_cell,

    output logic  spare_req,
    output cell_t spare_cell,
    input  logic  spare_grant,

    output logic     cellwr_req,
    output cell_wr_t cellwr,
    input  logic     cellwr_grant,
    input  logic     cellwr_last_done,

    output logic           hdr_req,
    output logic   [255:0] hdr_data,
    output len_t           hdr_len,
    output logic           hdr_class_valid,
    output class_t         hdr_class,
    input  logic           hdr_grant,

    input logic     lookup_valid,
    input parse_t   lookup_parse,
    input fdb_rsp_t lookup_fdb,

    output logic    commit_req,
    output commit_t commit,
    input  logic    commit_grant,

    output logic express
);

  localparam bit LINK_EXPRESS = (CTX < UPLINK_CTX_BASE) && (CTX % 2 == 0);
  localparam bit LINK = (CTX < UPLINK_CTX_BASE);
  localparam bit HOST = (CTX == HOST_CTX);
  localparam port_t PORT = (CTX < UPLINK_CTX_BASE) ? port_t'(CTX / 2) :
      port_t'(CTX - UPLINK_CTX_BASE + UPLINK_PORT_BASE);
  localparam int unsigned WORD_IDX_W = $unsigned($clog2(WORDS_PER_CELL));
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_CELL - 1);
  localparam int unsigned HDR_BYTES = 32;
  localparam int unsigned HDR_WORDS = HDR_BYTES * 8 / WORD_BITS;
  localparam logic [CELL_CNT_W-1:0] CELL_LIMIT = CELL_CNT_W'(MAX_CELLS);
  localparam int unsigned IDLE_W = $unsigned($clog2(IDLE_CYCLES + 1));
  localparam logic [IDLE_W-1:0] IDLE_LAST = IDLE_W'(IDLE_CYCLES);

  typedef struct packed {
    cell_t                 head;
    logic [GEN_W-1:0]      gen;
    len_t                  len;
    logic [CELL_CNT_W-1:0] cells;
    word_err_e             err;
    logic                  truncated;
    in_meta_t              meta;
    logic                  hdr_sent;
    logic                  ended;
    logic                  last_written;
    logic                  first_buf;
  } frame_rec_t;

  typedef struct packed {
    cell_t            idx;
    cell_t            next;
    cell_t            head;
    logic [GEN_W-1:0] gen;
    logic             first;
    logic             last;
  } cell_tag_t;

  // Cell buffers
  logic [1:0][WORDS_PER_CELL-1:0][WORD_BITS-1:0] buf_data;
  cell_tag_t [1:0] buf_tag;
  logic [1:0] buf_pending;
  logic [1:0] buf_hdr_ok;
  logic [1:0] buf_hdr_ok_next;
  logic fill_sel;
  logic drain_sel;
  logic [WORD_IDX_W-1:0] fill_count;

  // Cells held ahead
  logic current_valid;
  logic spare_valid;
  cell_t current_cell;
  cell_t spare_next_cell;
  logic current_valid_next;
  logic spare_valid_next;
  cell_t current_cell_next;
  cell_t spare_next_cell_next;
  logic parked;
  logic [IDLE_W-1:0] idle_count;

  // Frame records
  frame_rec_t [1:0] rec;
  frame_rec_t [1:0] rec_next;
  logic [1:0] rec_valid;
  logic [1:0] rec_valid_next;
  logic rec_wr_sel;
  logic rec_rd_sel;
  logic open_q;
  logic open_credited;
  logic [GEN_W-1:0] gen_count;
  frame_rec_t tail;
  frame_rec_t tail_next;
  frame_rec_t fresh;
  frame_rec_t head_rec;

  // Lookup result of the oldest frame
  logic lkp_valid;
  parse_t lkp_parse;
  fdb_rsp_t lkp_fdb;

  // Word decode
  len_t word_bytes;
  logic [WORD_BITS-1:0] word_data_kept;
  logic [WORDS_PER_CELL-1:0] words_unfilled;
  logic at_limit;
  logic no_space;
  logic empty_cut;
  logic discard;
  logic sof_waiting;
  in_meta_t sof_meta;
  logic sof_credited;
  logic need_next;
  logic cut;
  logic word_has_data;
  logic fill_free;
  logic can_end;
  logic can_continue;
  logic accept;
  logic sof_accept;
  logic data_accept;
  logic trunc;
  logic end_event;
  logic write_word;
  logic complete;
  logic new_first;
  cell_tag_t new_tag;

  assign tail = rec[rec_wr_sel];
  assign head_rec = rec[rec_rd_sel];

  assign word_bytes = !word.eof ? len_t'(WORD_BITS / 8) :
      (word.bytes == 3'd0) ? len_t'(WORD_BITS / 8) : len_t'(word.bytes);
  assign at_limit = (tail.cells == CELL_LIMIT);
  assign no_space = (tail.err == WERR_NO_SPACE);
  assign discard = at_limit || no_space;
  assign fill_free = !buf_pending[fill_sel];

  // A frame cut at its start word holds no cell and ends without one
  assign empty_cut = no_space && (tail.cells == '0) && (fill_count == '0);
  assign can_end = empty_cut || (fill_free && current_valid);
  assign can_continue = discard ||
      (fill_free && ((fill_count != LAST_WORD) || (current_valid && spare_valid)));

  // A frame without credit waits for its head cell while the pool is open to
  // it, and is cut at once otherwise. The host always waits.
  assign sof_waiting = init_done && port_up && word_valid && word.sof && !open_q;
  assign sof_meta = in_meta_t'(word.data[$bits(in_meta_t)-1:0]);
  assign sof_credited = LINK && hold_classes[sof_meta.tclass];

  // Cut when the next cell is needed now and the pool is closed to this frame
  assign need_next = init_done && port_up && open_q && word_valid && !word.sof && !word.eof
      && !discard && fill_free && (fill_count == LAST_WORD) && current_valid && !spare_valid;
  assign cut = need_next && !HOST && !open_credited && !pool_open;

  assign word_has_data = !discard && !cut && !(word.eof && (word.err != WERR_NONE));

  always_comb begin
    word_ready = 1'b0;
    if (init_done && port_up) begin
      if (word.sof) begin
        word_ready = !open_q && !rec_valid[rec_wr_sel]
            && (sof_credited || current_valid || (!HOST && !pool_open));
      end else if (!open_q) begin
        word_ready = 1'b1;
      end else if (word.eof) begin
        word_ready = can_end;
      end else begin
        word_ready = can_continue || cut;
      end
    end
  end

  // A frame is cut short when its port goes down or a new frame starts
  // without an end word. The cut waits for a free buffer and a held cell.
  assign accept = word_valid && word_ready;
  assign sof_accept = accept && word.sof;
  assign data_accept = accept && !word.sof && open_q;
  assign trunc = init_done && open_q && can_end && (!port_up || (word_valid && word.sof));
  assign end_event = (data_accept && word.eof) || trunc;
  assign write_word = data_accept && word_has_data;
  assign complete = (end_event && !empty_cut) || (write_word && (fill_count == LAST_WORD));
  assign new_first = (tail.cells == '0);

  always_comb begin
    new_tag.idx   = current_cell;
    new_tag.next  = end_event ? cell_t'(0) : spare_next_cell;
    new_tag.head  = new_first ? current_cell : tail.head;
    new_tag.gen   = tail.gen;
    new_tag.first = new_first;
    new_tag.last  = end_event;
  end

  // Record updates
  always_comb begin
    fresh = '0;
    fresh.meta = sof_meta;
    fresh.gen = gen_count;
    fresh.first_buf = fill_sel;
    fresh.err = (!sof_credited && !current_valid) ? WERR_NO_SPACE : WERR_NONE;

    tail_next = tail;
    if (write_word) begin
      tail_next.len = tail.len + word_bytes;
    end
    if (data_accept && at_limit && !no_space && !(word.eof && (word.err != WERR_NONE))) begin
      tail_next.truncated = 1'b1;
    end
    if (cut) begin
      tail_next.err = WERR_NO_SPACE;
    end
    if (complete) begin
      tail_next.cells = tail.cells + 1'b1;
      if (new_first) begin
        tail_next.head = current_cell;
      end
    end
    if (end_event) begin
      tail_next.ended = 1'b1;
      if (empty_cut) begin
        tail_next.last_written = 1'b1;
      end
      if (trunc) begin
        tail_next.truncated = 1'b1;
      end else if (!no_space) begin
        tail_next.err = word.err;
      end
    end

    rec_next = rec;
    rec_valid_next = rec_valid;
    if (sof_accept) begin
      rec_next[rec_wr_sel] = fresh;
      rec_valid_next[rec_wr_sel] = 1'b1;
    end else if (open_q) begin
      rec_next[rec_wr_sel] = tail_next;
    end
    if (hdr_grant) begin
      rec_next[rec_rd_sel].hdr_sent = 1'b1;
    end
    if (cellwr_last_done) begin
      rec_next[rec_rd_sel].last_written = 1'b1;
    end
    if (commit_grant) begin
      rec_valid_next[rec_rd_sel] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec <= '0;
      rec_valid <= '0;
    end else if (sof_accept || open_q || hdr_grant || cellwr_last_done || commit_grant) begin
      rec <= rec_next;
      rec_valid <= rec_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_credited <= 1'b0;
      rec_wr_sel <= 1'b0;
      gen_count <= '0;
    end else if (sof_accept) begin
      open_q <= 1'b1;
      open_credited <= sof_credited;
      gen_count <= gen_count + 1'b1;
    end else if (end_event) begin
      open_q <= 1'b0;
      rec_wr_sel <= !rec_wr_sel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rd_sel <= 1'b0;
    end else if (commit_grant) begin
      rec_rd_sel <= !rec_rd_sel;
    end
  end

  // Bytes past the frame's end are stored as zeros. The whole cell goes
  // through SECDED and every lane's check feeds the copy's poison flag, so a
  // short last cell must not carry words left over from reset.
  always_comb begin
    for (int unsigned i = 0; i < WORD_BITS / 8; i++) begin
      word_data_kept[8*i+:8] = (word_bytes > len_t'(i)) ? word.data[8*i+:8] : 8'h00;
    end
  end

  assign words_unfilled = {WORDS_PER_CELL{1'b1}} << fill_count;

  // Cell buffers
  for (genvar b = 0; b < 2; b++) begin : g_buf
    localparam logic BUF_SEL = (b == 1);

    for (genvar w = 0; w < WORDS_PER_CELL; w++) begin : g_word
      localparam logic [WORD_IDX_W-1:0] WORD_SEL = WORD_IDX_W'($unsigned(w));

      logic word_load;
      logic word_pad;

      assign word_load = write_word && (fill_sel == BUF_SEL) && (fill_count == WORD_SEL);
      assign word_pad  = end_event && !empty_cut && (fill_sel == BUF_SEL) && words_unfilled[w]
          && !word_load;

      always_ff @(posedge clk) begin
        if (word_load || word_pad) begin
          buf_data[b][w] <= word_load ? word_data_kept : '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (complete && (fill_sel == BUF_SEL)) begin
        buf_tag[b] <= new_tag;
      end
    end
  end

  always_comb begin
    buf_hdr_ok_next = buf_hdr_ok;
    if (cellwr_grant) begin
      buf_hdr_ok_next[drain_sel] = 1'b0;
    end
    if (complete && !new_first) begin
      buf_hdr_ok_next[fill_sel] = 1'b1;
    end
    if (hdr_grant && !(head_rec.ended && (head_rec.cells == '0))) begin
      buf_hdr_ok_next[head_rec.first_buf] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_hdr_ok <= '0;
    end else begin
      buf_hdr_ok <= buf_hdr_ok_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_pending <= '0;
    end else if (complete || cellwr_grant) begin
      if (complete) begin
        buf_pending[fill_sel] <= 1'b1;
      end
      if (cellwr_grant) begin
        buf_pending[drain_sel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel   <= 1'b0;
      fill_count <= '0;
    end else if (complete) begin
      fill_sel   <= !fill_sel;
      fill_count <= '0;
    end else if (write_word) begin
      fill_count <= fill_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_sel <= 1'b0;
    end else if (cellwr_grant) begin
      drain_sel <= !drain_sel;
    end
  end

  // Cells held ahead
  always_comb begin
    current_valid_next = current_valid;
    current_cell_next = current_cell;
    spare_valid_next = spare_valid;
    spare_next_cell_next = spare_next_cell;
    if (complete) begin
      current_valid_next = spare_valid;
      current_cell_next  = spare_next_cell;
      spare_valid_next   = 1'b0;
    end
    if (spare_grant) begin
      current_valid_next = 1'b0;
    end
    if (alloc_grant) begin
      if (!current_valid_next) begin
        current_valid_next = 1'b1;
        current_cell_next  = alloc_cell;
      end else begin
        spare_valid_next = 1'b1;
        spare_next_cell_next = alloc_cell;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      spare_valid   <= 1'b0;
    end else if (complete || spare_grant || alloc_grant) begin
      current_valid <= current_valid_next;
      spare_valid   <= spare_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (complete || alloc_grant) begin
      current_cell <= current_cell_next;
      spare_next_cell <= spare_next_cell_next;
    end
  end

  // Idle return of the held cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked <= 1'b0;
    end else if (sof_accept) begin
      parked <= 1'b0;
    end else if (spare_grant) begin
      parked <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (open_q || !current_valid || parked) begin
      idle_count <= '0;
    end else if (idle_count != IDLE_LAST) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // Lookup result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_valid <= 1'b0;
    end else if (lookup_valid) begin
      lkp_valid <= 1'b1;
    end else if (commit_grant) begin
      lkp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      lkp_parse <= lookup_parse;
      lkp_fdb   <= lookup_fdb;
    end
  end

  // Requests
  assign express = LINK_EXPRESS || (lkp_valid && lkp_parse.express);

  // A frame cut for space takes no further cell. A frame cut at its start
  // ends without one, so a cell taken for it would stay held.
  assign alloc_req = init_done &&
      ((!current_valid && (open_q ? !no_space : (!parked || sof_waiting)))
       || (current_valid && !spare_valid && open_q && !no_space));
  assign alloc_credited = LINK && open_q && open_credited;

  assign spare_req = init_done && !open_q && current_valid && !parked && (idle_count == IDLE_LAST);
  assign spare_cell = current_cell;

  assign cellwr_req = buf_pending[drain_sel] && buf_hdr_ok[drain_sel];

  always_comb begin
    cellwr.idx = buf_tag[drain_sel].idx;
    cellwr.next = buf_tag[drain_sel].next;
    cellwr.head = buf_tag[drain_sel].head;
    cellwr.gen = buf_tag[drain_sel].gen;
    cellwr.first = buf_tag[drain_sel].first;
    cellwr.last = buf_tag[drain_sel].last;
    cellwr.express = express;
    cellwr.data = CELL_BITS'(buf_data[drain_sel]);
  end

  assign hdr_req = rec_valid[rec_rd_sel] && !head_rec.hdr_sent &&
      (head_rec.ended || (head_rec.len >= len_t'(HDR_BYTES)));
  assign hdr_data = 256'(buf_data[head_rec.first_buf][HDR_WORDS-1:0]);
  assign hdr_len = head_rec.len;
  assign hdr_class_valid = head_rec.meta.class_valid;
  assign hdr_class = head_rec.meta.tclass;

  assign commit_req = rec_valid[rec_rd_sel] && head_rec.ended && head_rec.last_written && lkp_valid;

  always_comb begin
    commit.ctx = ctx_t'(CTX);
    commit.in_port = PORT;
    commit.head = head_rec.head;
    commit.gen = head_rec.gen;
    commit.len = head_rec.len;
    commit.cells = head_rec.cells;
    commit.err = head_rec.err;
    commit.truncated = head_rec.truncated;
    commit.meta = head_rec.meta;
    commit.parse = lkp_parse;
    commit.fdb = lkp_fdb;
  end

endmodule
