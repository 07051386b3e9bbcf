// Frame reader of one egress context. It takes dispatched copies in order,
// reads each copy's descriptor for the metadata word and walks its cell chain
// one cell at a time into a single-cell staging register, from which words go
// to the port FIFO behind the metadata word. The next cell is asked for while
// the last few words of the staged one are still leaving, when the port FIFO
// has room for them, so a context streams without gaps.
module ptl_egress_reader
  import ptl_pkg::*;
#(
    parameter bit          EXPRESS_CTX     = 1'b0,
    parameter bit          HOST_CTX_READER = 1'b0,
    parameter bit          LINK_CTX_READER = 1'b0,
    parameter int unsigned DISPATCH_DEPTH  = 3,
    parameter int unsigned EARLY_WORDS     = 2,
    parameter int unsigned FREE_W          = 6
) (
    input logic clk,
    input logic rst_n,
    input logic port_down,

    // Dispatch
    input  logic      dispatch_push,
    input  dispatch_t dispatch,
    output logic      dispatch_room,
    output logic      ctx_ready,

    // Descriptor read
    output logic      desc_request,
    output desc_idx_t desc_request_idx,
    input  logic      desc_grant,
    input  logic      desc_response,
    // Only the R-tag and timestamp request fields go into the metadata word
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t     desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      desc_fatal,

    // Cell read
    output logic cell_request,
    output cell_t cell_request_idx,
    input logic cell_grant,
    input logic release_room,
    input logic cell_response,
    input logic [CELL_BITS-1:0] cell_data,
    input cell_t cell_next,
    input logic cell_fatal,

    // Copy done
    output logic     release_valid,
    output release_t release_copy,
    output logic     fetch_done,
    output logic     fetch_discarded,
    output logic     poison_valid,
    output logic     cell_error_valid,
    output cell_t    cell_error_idx,

    // Port FIFO
    output logic                xing_valid,
    output xword_t              xing_word,
    input  logic                xing_ready,
    input  logic   [FREE_W-1:0] xing_free
);

  localparam int unsigned WORD_CNT_W = 4;
  localparam logic [CELL_CNT_W-1:0] LAST_CELL = 1;
  localparam int unsigned DISPATCH_COUNT_W = $clog2(DISPATCH_DEPTH + 1);

  typedef logic [WORD_CNT_W-1:0] word_cnt_t;

  // Dispatched copies
  logic                             fifo_empty;
  logic                             fifo_full;
  logic                             fifo_pop;
  dispatch_t                        fifo_head;
  logic      [DISPATCH_COUNT_W-1:0] fifo_count;

  ptl_fifo #(
      .WIDTH($bits(dispatch_t)),
      .DEPTH(DISPATCH_DEPTH)
  ) u_dispatch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch_push),
      .push_data(dispatch),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // One slot stays free for a dispatch already in the scheduler's pipeline
  assign dispatch_room = !fifo_full;
  assign ctx_ready     = (32'(fifo_count) + 1) < DISPATCH_DEPTH;

  // Copy being fetched
  logic                       cur_valid;
  // The context number of the dispatch is implied by the reader
  /* verilator lint_off UNUSEDSIGNAL */
  dispatch_t                  cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CELL_CNT_W-1:0] cur_cells_left;
  cell_t                      cur_next_cell;
  len_t                       cur_bytes_left;
  logic                       cur_first;
  logic                       cur_desc_need;
  logic                       cur_desc_wait;
  logic                       cur_poison;

  // Outstanding cell read
  logic                       read_out;
  cell_t                      read_cell;
  logic      [           6:0] read_bytes;
  logic                       read_first;
  logic                       read_last;

  // Metadata word
  logic                       meta_valid;
  logic      [ WORD_BITS-1:0] meta_word;
  logic                       meta_sent;

  // Staged cell
  logic                       stage_valid;
  logic      [ CELL_BITS-1:0] stage_data;
  word_cnt_t                  stage_words;
  word_cnt_t                  stage_ptr;
  logic                       stage_first;
  logic                       stage_last;
  logic      [           2:0] stage_last_bytes;
  logic                       stage_poison;

  // Output word
  logic                       out_valid;
  xword_t                     out_word;
  logic                       out_discard;
  logic                       frame_discard;

  // Loading the next copy waits for the previous descriptor to come back
  assign fifo_pop         = !cur_valid && !fifo_empty && !cur_desc_wait && !cur_desc_need;

  // Descriptor request
  assign desc_request     = cur_desc_need && !meta_valid;
  assign desc_request_idx = cur.entry.desc;

  // Staging room for a new cell
  logic      stage_need_meta;
  word_cnt_t stage_remaining;
  logic      stage_room;
  logic      out_take;
  logic      push_meta;
  logic      push_word;

  assign stage_need_meta = stage_valid && stage_first && !meta_sent;
  assign stage_remaining = stage_words - stage_ptr + word_cnt_t'(stage_need_meta);
  assign stage_room = !stage_valid
                      || ((32'(stage_remaining) <= EARLY_WORDS) && !(stage_need_meta && !meta_valid)
                          && (port_down || (32'(xing_free) > 32'(stage_remaining))));

  assign cell_request = cur_valid && (cur_cells_left != '0) && !read_out && stage_room
                        && release_room;
  assign cell_request_idx = cur_next_cell;

  // Cell size of the read being granted
  logic [6:0] grant_bytes;

  assign grant_bytes = (cur_bytes_left > len_t'(CELL_BYTES)) ? 7'(CELL_BYTES) : 7'(cur_bytes_left);

  // Fetch state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid     <= 1'b0;
      cur_desc_need <= 1'b0;
      cur_desc_wait <= 1'b0;
      read_out      <= 1'b0;
      meta_valid    <= 1'b0;
    end else begin
      if (fifo_pop) begin
        cur_valid     <= 1'b1;
        cur_desc_need <= 1'b1;
      end else if (cell_response && read_last) begin
        cur_valid <= 1'b0;
      end

      if (desc_request && desc_grant) begin
        cur_desc_need <= 1'b0;
        cur_desc_wait <= 1'b1;
      end else if (desc_response) begin
        cur_desc_wait <= 1'b0;
      end

      if (cell_request && cell_grant) begin
        read_out <= 1'b1;
      end else if (cell_response) begin
        read_out <= 1'b0;
      end

      if (desc_response) begin
        meta_valid <= 1'b1;
      end else if (push_meta) begin
        meta_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      cur            <= fifo_head;
      cur_cells_left <= cells_of(fifo_head.entry.len);
      cur_next_cell  <= fifo_head.entry.head;
      cur_bytes_left <= fifo_head.entry.len;
      cur_first      <= 1'b1;
      cur_poison     <= 1'b0;
    end else begin
      if (cell_request && cell_grant) begin
        cur_cells_left <= cur_cells_left - 1'b1;
        cur_bytes_left <= cur_bytes_left - len_t'(grant_bytes);
        cur_first      <= 1'b0;
      end
      if (cell_response) begin
        cur_next_cell <= cell_next;
        cur_poison    <= cur_poison || cell_fatal;
      end
    end

    if (cell_request && cell_grant) begin
      read_cell  <= cur_next_cell;
      read_bytes <= grant_bytes;
      read_first <= cur_first;
      read_last  <= (cur_cells_left == LAST_CELL);
    end
  end

  // Metadata from the dispatch and the descriptor. A descriptor that failed
  // its check gives no R-tag or timestamp request, and to the host it gives
  // port 0 and a zero stamp.
  eg_meta_t      port_meta;
  host_eg_meta_t host_meta;

  always_comb begin
    port_meta = cur.meta;
    host_meta = '0;
    host_meta.tclass = cur.meta.tclass;
    if (!desc_fatal) begin
      port_meta.rtag_valid = desc.rtag_valid;
      port_meta.ts_req     = desc.ts_req;
      port_meta.seq_or_tag = desc.rtag_valid ? desc.rtag_seq : {8'b0, desc.ts_tag};
      host_meta.in_port    = desc.in_port;
      host_meta.tclass     = desc.tclass;
      host_meta.ts         = desc.ts;
      host_meta.ts_req     = desc.ts_req;
      host_meta.ts_tag     = desc.ts_tag;
    end

    // A link carries no R-tag, and the top bit of its tag field is the
    // scheduler's resume flag
    if (LINK_CTX_READER) begin
      port_meta.seq_or_tag = '0;
      port_meta.seq_or_tag[META_RESUME_BIT] = cur.meta.seq_or_tag[META_RESUME_BIT];
      if (!desc_fatal) port_meta.seq_or_tag[7:0] = desc.ts_tag;
    end
  end
  always_ff @(posedge clk) begin
    if (desc_response) begin
      meta_word <= HOST_CTX_READER ? WORD_BITS'(host_meta) : WORD_BITS'(port_meta);
    end
  end

  // Staging and output word
  assign out_take  = !out_valid || xing_ready || out_discard || port_down;
  assign push_meta = out_take && stage_need_meta && meta_valid;
  assign push_word = out_take && stage_valid && !stage_need_meta;

  logic stage_eof;

  assign stage_eof = stage_last && (stage_ptr == stage_words - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      meta_sent     <= 1'b0;
      out_valid     <= 1'b0;
      frame_discard <= 1'b0;
      out_discard   <= 1'b0;
    end else begin
      if (cell_response) begin
        stage_valid <= 1'b1;
      end else if (push_word && (stage_ptr == stage_words - 1'b1)) begin
        stage_valid <= 1'b0;
      end

      if (cell_response) begin
        meta_sent <= 1'b0;
      end else if (push_meta) begin
        meta_sent <= 1'b1;
      end

      if (push_meta || push_word) begin
        out_valid <= 1'b1;
      end else if (out_take) begin
        out_valid <= 1'b0;
      end

      // A copy whose port was down at any time is dropped to its end, so a
      // port that comes back up never sees a partial frame.
      if (push_meta) begin
        frame_discard <= port_down;
      end else if (port_down) begin
        frame_discard <= 1'b1;
      end
      if (push_meta) begin
        out_discard <= port_down;
      end else if (push_word) begin
        out_discard <= frame_discard || port_down;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_response) begin
      stage_data       <= cell_data;
      stage_words      <= word_cnt_t'((read_bytes + 7'd7) >> 3);
      stage_ptr        <= '0;
      stage_first      <= read_first;
      stage_last       <= read_last;
      stage_last_bytes <= read_bytes[2:0];
      stage_poison     <= cur_poison || cell_fatal;
    end else if (push_word) begin
      stage_ptr <= stage_ptr + 1'b1;
    end

    if (push_meta) begin
      out_word         <= '0;
      out_word.data    <= meta_word;
      out_word.sof     <= 1'b1;
      out_word.express <= EXPRESS_CTX;
    end else if (push_word) begin
      out_word.data    <= stage_data[{stage_ptr[2:0], 6'd0}+:WORD_BITS];
      out_word.sof     <= 1'b0;
      out_word.eof     <= stage_eof;
      out_word.bytes   <= stage_eof ? stage_last_bytes : 3'd0;
      out_word.err     <= (stage_eof && stage_poison) ? WERR_CRC : WERR_NONE;
      out_word.express <= EXPRESS_CTX;
    end
  end

  assign xing_valid = out_valid && !out_discard && !port_down;
  assign xing_word  = out_word;

  // Copy fully fetched
  always_comb begin
    release_copy         = '0;
    release_copy.desc    = cur.entry.desc;
    release_copy.head    = cur.entry.head;
    release_copy.eg_port = port_t'(cur.qid[QUEUE_W-1:CLASS_W]);
    release_copy.tclass  = cur.qid[CLASS_W-1:0];
    release_copy.cells   = cells_of(cur.entry.len);
    release_copy.flushed = 1'b0;
  end

  assign release_valid    = cell_response && read_last;

  // Last word handed on, and whether the port will see the copy
  assign fetch_done       = push_word && stage_eof;
  assign fetch_discarded  = frame_discard || port_down;
  assign poison_valid     = cell_response && read_last && (cur_poison || cell_fatal);
  assign cell_error_valid = cell_response && cell_fatal;
  assign cell_error_idx   = read_cell;

endmodule
