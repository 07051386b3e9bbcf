// Endpoint link reassembly and delivery into the ingress word stream. Every
// accepted link frame becomes one job that says which words to emit: a
// dataless error end for a packet that is being dropped, the metadata word of
// a new packet, then the frame's payload words from the receive buffer, or a
// skip over them. A drain pipeline turns jobs into words at one per clock.
module ptl_link_rx_deliver
  import ptl_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH  = 64,
    parameter  int unsigned JOB_DEPTH  = 8,
    localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic           flush,
    input logic           reassembly_reset,
    input logic [LEN_W:0] max_frame,

    input  logic                  rx_buf_wr_en,
    input  logic [BUF_ADDR_W-1:0] rx_buf_wr_addr,
    input  logic [          63:0] rx_buf_wr_data,
    output logic [  BUF_ADDR_W:0] rx_buf_rd_ptr,
    output logic                  rx_job_space,

    input logic            rx_frame_valid,
    // Version, sequence number and reserved bits were checked by the receiver
    /* verilator lint_off UNUSEDSIGNAL */
    input link_hdr_t       rx_frame_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [7:0] rx_frame_term,
    input logic      [8:0] rx_frame_bytes,
    input ctime_t          rx_frame_ts,

    output logic   port_xing_in_valid,
    output xword_t port_xing_in_word,
    input  logic   xing_port_in_ready
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned PKT_LEN_W = LEN_W + 1;
  typedef logic [PKT_LEN_W-1:0] pkt_len_t;

  typedef struct packed {
    logic       express;
    logic       close;
    word_err_e  close_err;
    logic       sof;
    class_t     tclass;
    ctime_t     ts;
    logic       skip;
    logic [5:0] nwords;
    logic [2:0] last_bytes;
    logic       eof;
    word_err_e  err;
  } job_t;

  typedef enum logic [1:0] {
    ITEM_CLOSE,
    ITEM_META,
    ITEM_DATA
  } item_e;

  typedef struct packed {
    item_e      kind;
    logic       express;
    word_err_e  close_err;
    class_t     tclass;
    ctime_t     ts;
    logic       eof;
    logic [2:0] bytes;
    word_err_e  err;
  } item_t;

  // Reassembly contexts, index 1 express
  logic   [          1:0]                  ctx_open;
  logic   [          1:0]                  close_pending;
  class_t [          1:0]                  ctx_class;
  logic   [          1:0][LINK_FRAG_W-1:0] ctx_next_frag;
  logic   [          1:0][  PKT_LEN_W-1:0] ctx_count;

  logic                                    kind;
  logic                                    term_more;
  logic                                    term_abort;
  logic                                    continuing;
  logic                                    orphan;
  logic                                    order_break;
  logic                                    misfit;
  logic   [PKT_LEN_W-1:0]                  count_new;
  logic   [PKT_LEN_W-1:0]                  max_len;
  logic                                    too_long;
  logic                                    too_short;
  logic                                    partial_out;
  job_t                                    frame_job;
  logic                                    frame_keep;
  logic                                    next_open;

  assign kind       = rx_frame_hdr.express;
  assign term_more  = (rx_frame_term == K_END_MORE);
  assign term_abort = (rx_frame_term == K_ABORT);
  // Packets are carried without their FCS
  assign max_len    = max_frame - pkt_len_t'(4);

  always_comb begin
    continuing = !rx_frame_hdr.first && ctx_open[kind];
    orphan = !rx_frame_hdr.first && !ctx_open[kind];
    order_break = continuing && ((rx_frame_hdr.frag != ctx_next_frag[kind]) ||
                                 (rx_frame_hdr.tclass != ctx_class[kind]));
    misfit = term_more && (rx_frame_bytes[5:0] != 6'd0);
    count_new = (continuing ? ctx_count[kind] : '0) + pkt_len_t'(rx_frame_bytes);
    too_long = count_new > max_len;
    too_short = !term_more && !term_abort && (count_new < pkt_len_t'(MIN_FRAME_BYTES));
    // Words of this packet already sit in the ingress stream
    partial_out = ctx_open[kind];

    frame_keep = !orphan && !order_break && !misfit && !too_long && !term_abort &&
                 !(rx_frame_hdr.first && (rx_frame_hdr.frag != '0));

    frame_job = '0;
    frame_job.express = kind;
    frame_job.tclass = rx_frame_hdr.tclass;
    frame_job.ts = rx_frame_ts;
    frame_job.nwords = 6'((rx_frame_bytes + 9'd7) >> 3);
    frame_job.last_bytes = rx_frame_bytes[2:0];
    frame_job.skip = !frame_keep;
    frame_job.sof = frame_keep && rx_frame_hdr.first;
    frame_job.eof = frame_keep && !term_more;
    frame_job.err = too_short ? WERR_LENGTH : WERR_NONE;
    frame_job.close = close_pending[kind] || (partial_out && (rx_frame_hdr.first || !frame_keep));
    // A packet cut by a re-sync or by a new first frame is truncated, one
    // broken by its own link frames is a framing or length error
    if (close_pending[kind] || (partial_out && rx_frame_hdr.first)) begin
      frame_job.close_err = WERR_TRUNCATED;
    end else if (too_long) begin
      frame_job.close_err = WERR_LENGTH;
    end else begin
      frame_job.close_err = WERR_FRAMING;
    end

    // A broken packet closes its context, so its later link frames arrive as
    // orphans and are skipped up to the next first frame
    next_open = frame_keep && term_more;
  end

  // Job queue
  job_t                           job_push_data;
  logic                           job_push;
  logic                           job_full;
  logic                           job_pop;
  job_t                           job_head;
  logic                           job_empty;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic                           close_push;
  logic                           close_kind;

  assign close_kind = close_pending[1];
  assign close_push = !rx_frame_valid && (close_pending != 2'b00) && !job_full;

  always_comb begin
    job_push_data = frame_job;
    if (!rx_frame_valid) begin
      job_push_data           = '0;
      job_push_data.express   = close_kind;
      job_push_data.close     = 1'b1;
      job_push_data.close_err = WERR_TRUNCATED;
    end
  end

  assign job_push     = (rx_frame_valid || close_push) && !flush;
  assign rx_job_space = (job_count < ($clog2(JOB_DEPTH + 1))'(JOB_DEPTH - 2));

  ptl_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_push_data),
      .full     (job_full),
      .pop      (job_pop),
      .pop_data (job_head),
      .empty    (job_empty),
      .count    (job_count)
  );

  // Context update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open      <= '0;
      close_pending <= '0;
      ctx_next_frag <= '0;
      ctx_count     <= '0;
      ctx_class     <= '0;
    end else if (flush) begin
      ctx_open      <= '0;
      close_pending <= '0;
    end else begin
      if (rx_frame_valid) begin
        ctx_open[kind]      <= next_open;
        close_pending[kind] <= 1'b0;
        if (frame_keep) begin
          ctx_next_frag[kind] <= rx_frame_hdr.frag + 1'b1;
          ctx_count[kind]     <= count_new;
          ctx_class[kind]     <= rx_frame_hdr.tclass;
        end
      end else if (close_push) begin
        close_pending[close_kind] <= 1'b0;
      end
      if (reassembly_reset) begin
        close_pending <= close_pending | ctx_open;
        ctx_open      <= '0;
      end
    end
  end

  // Receive buffer
  logic [        63:0] buf_rd_data;
  logic                buf_rd_en;
  logic [BUF_ADDR_W:0] rd_ptr;

  ptl_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(64)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (buf_rd_en),
      .rd_addr(rd_ptr[BUF_ADDR_W-1:0]),
      .rd_data(buf_rd_data),
      .wr_en  (rx_buf_wr_en),
      .wr_addr(rx_buf_wr_addr),
      .wr_data(rx_buf_wr_data)
  );

  // Drain issue. A job that arrives at an empty queue issues its first item
  // in the same clock, as long as that item is not its last, so the queue
  // never pops a job it has not stored yet.
  job_t                            head;
  logic                            head_valid;
  logic                            bypass;
  logic                            close_done;
  logic                            meta_done;
  logic  [                    5:0] data_index;
  logic                            need_close;
  logic                            need_meta;
  logic                            need_data;
  logic                            room;
  logic                            issue;
  item_t                           issue_item;
  logic                            issue_last;
  logic                            job_done;
  logic                            q1_valid;
  item_t                           q1_item;
  logic  [$clog2(OUT_DEPTH+1)-1:0] out_count;

  assign bypass = job_empty && job_push;
  assign head = bypass ? job_push_data : job_head;
  assign head_valid = !job_empty || (bypass && !issue_last);
  assign need_close = head.close && !close_done;
  assign need_meta = head.sof && !meta_done;
  assign need_data = !head.skip && (data_index != head.nwords);
  assign room = (32'(out_count) + 32'(q1_valid)) < OUT_DEPTH;

  always_comb begin
    issue_item           = '0;
    issue_item.express   = head.express;
    issue_item.close_err = head.close_err;
    issue_item.tclass    = head.tclass;
    issue_item.ts        = head.ts;
    issue_last           = 1'b0;
    if (need_close) begin
      issue_item.kind = ITEM_CLOSE;
      issue_last      = !need_meta && !need_data;
    end else if (need_meta) begin
      issue_item.kind = ITEM_META;
      issue_last      = !need_data;
    end else begin
      issue_item.kind  = ITEM_DATA;
      issue_last       = (data_index + 1'b1 == head.nwords);
      issue_item.eof   = issue_last && head.eof;
      issue_item.bytes = issue_item.eof ? head.last_bytes : 3'd0;
      issue_item.err   = issue_item.eof ? head.err : WERR_NONE;
    end
  end

  assign issue = head_valid && !flush && (need_close || need_meta || need_data) && room;
  assign job_done = !job_empty && (flush || !(need_close || need_meta || need_data) ||
                                   (issue && issue_last));
  assign job_pop = job_done;
  assign buf_rd_en = issue && (issue_item.kind == ITEM_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_done <= 1'b0;
      meta_done  <= 1'b0;
      data_index <= '0;
      rd_ptr     <= '0;
    end else begin
      if (job_done) begin
        close_done <= 1'b0;
        meta_done  <= 1'b0;
        data_index <= '0;
      end else if (issue) begin
        if (issue_item.kind == ITEM_CLOSE) begin
          close_done <= 1'b1;
        end
        if (issue_item.kind == ITEM_META) begin
          meta_done <= 1'b1;
        end
        if (issue_item.kind == ITEM_DATA) begin
          data_index <= data_index + 1'b1;
        end
      end
      if (buf_rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
      end else if (job_done && (job_head.skip || flush)) begin
        rd_ptr <= rd_ptr + (BUF_ADDR_W + 1)'(job_head.nwords - data_index);
      end
    end
  end

  assign rx_buf_rd_ptr = rd_ptr;

  // Drain pipeline. The word is formed from the buffer's registered read
  // data in the clock after the issue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else begin
      q1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      q1_item <= issue_item;
    end
  end

  in_meta_t out_meta;
  xword_t   out_push_word;

  always_comb begin
    out_meta              = '0;
    out_meta.class_valid  = 1'b1;
    out_meta.tclass       = q1_item.tclass;
    out_meta.ts           = q1_item.ts;

    out_push_word         = '0;
    out_push_word.express = q1_item.express;
    case (q1_item.kind)
      ITEM_CLOSE: begin
        out_push_word.eof = 1'b1;
        out_push_word.err = q1_item.close_err;
      end
      ITEM_META: begin
        out_push_word.data = WORD_BITS'(out_meta);
        out_push_word.sof  = 1'b1;
      end
      ITEM_DATA: begin
        out_push_word.data  = buf_rd_data;
        out_push_word.eof   = q1_item.eof;
        out_push_word.bytes = q1_item.bytes;
        out_push_word.err   = q1_item.err;
      end
      default: ;
    endcase
  end

  // Output queue
  logic out_empty;
  logic out_pop;
  // Words are issued only with room in the queue, so its full flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire  out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_pop = flush ? !out_empty : (port_xing_in_valid && xing_port_in_ready);

  ptl_fifo #(
      .WIDTH($bits(xword_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (q1_valid && !flush),
      .push_data(out_push_word),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (port_xing_in_word),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign port_xing_in_valid = !out_empty && !flush;

endmodule
