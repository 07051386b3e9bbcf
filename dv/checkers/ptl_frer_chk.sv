// Checker for ptl_frer, with the stream delivery invariant
module ptl_frer_chk
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
#(
    parameter int unsigned STREAMS = NUM_STREAMS,
    parameter int unsigned WB_DEPTH = 12,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input reg_req_t                                 reg_req,
    input reg_rsp_t                                 reg_rsp,
    input logic                                     psfp_frer_commit_valid,
    input commit_t                                  psfp_frer_commit,
    input stream_side_t                             psfp_frer_side,
    input logic                                     frer_psfp_commit_ready,
    input logic                                     frer_admit_commit_valid,
    input commit_t                                  frer_admit_commit,
    input stream_side_t                             frer_admit_side,
    input logic                                     admit_frer_commit_ready,
    input logic                                     admit_frer_done_valid,
    input logic                                     admit_frer_done_admitted,
    input logic                                     frer_count_valid,
    input frer_count_t                              frer_count,
    input logic                                     count_frer_ready,
    input logic                                     frer_init_done,
    input logic                                     frame_read,
    input logic                                     in_hazard,
    input logic                                     window_go,
    input logic                                     stream_busy,
    input logic         [   $clog2(WB_DEPTH+1)-1:0] wb_count,
    input logic         [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic         [$clog2(QUEUE_DEPTH+1)-1:0] sent_count,
    input logic                                     cmd_done,
    input logic                                     cmd_write,
    input logic         [                     15:0] cmd_index,
    input logic                                     sweep_drain,
    input stream_t                                  sweep_stream,
    input logic                                     head_valid,
    input logic                                     head_active,
    input logic                                     head_reset,
    input stream_cfg_t                              head_cfg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  commit_hold :
  assert property (frer_admit_commit_valid && !admit_frer_commit_ready |=>
                   frer_admit_commit_valid && $stable(
      frer_admit_commit
  ) && $stable(
      frer_admit_side
  ))
  else $error("ptl_frer_chk: frame changed before admission took it");

  count_hold :
  assert property (frer_count_valid && !count_frer_ready |=> frer_count_valid && $stable(
      frer_count
  ))
  else $error("ptl_frer_chk: counter record changed before it was taken");

  input_hold :
  assert property (psfp_frer_commit_valid && !frer_psfp_commit_ready |=>
                   psfp_frer_commit_valid && $stable(
      psfp_frer_commit
  ) && $stable(
      psfp_frer_side
  ))
  else $error("ptl_frer_chk: frame changed before FRER took it");

  no_frame_in_init :
  assert property (!frer_init_done |-> !frer_psfp_commit_ready)
  else $error("ptl_frer_chk: frame taken during the init sweep");

  reg_ack :
  assert property (reg_req.valid |=> reg_rsp.ack)
  else $error("ptl_frer_chk: register access not answered in one cycle");

  // Table ordering
  read_clear :
  assert property (frame_read |-> !in_hazard)
  else $error("ptl_frer_chk: stream read while an update of the stream is pending");

  window_alone :
  assert property (window_go |-> !stream_busy && !frame_read)
  else $error("ptl_frer_chk: window access with stream updates in flight");

  write_buffer_bound :
  assert property (32'(wb_count) <= WB_DEPTH)
  else $error("ptl_frer_chk: write buffer overflow");

  queue_bound :
  assert property ((32'(queue_count) <= QUEUE_DEPTH) && (sent_count <= queue_count))
  else $error("ptl_frer_chk: flight queue overflow");

  report_has_frame :
  assert property (admit_frer_done_valid |-> sent_count != 0)
  else $error("ptl_frer_chk: admission report without a frame");

  report_finds_head :
  assert property (admit_frer_done_valid |-> head_valid)
  else $error("ptl_frer_chk: admission report before the head was back from the RAM");

  // Stream delivery, the rule of the formal proof: a recovered stream is
  // admitted at most once per sequence number between two resets of its
  // recovery, and in order where the stream asks for it
  // The stream's settings and reset come with the head at the report
  typedef struct packed {
    logic    rtag_ok;
    stream_t stream;
    seq_t    seq;
  } sent_t;

  sent_t                     sent            [      $];
  logic        [STREAMS-1:0] known;
  seq_t                      last_seq        [STREAMS];
  int unsigned               epoch           [STREAMS];
  bit                        admitted_seen   [string];

  // Oldest frame waiting for its report, as seen before this edge
  logic                      front_valid;
  sent_t                     front;
  logic                      front_seen;
  logic                      front_repeat;
  logic                      front_recovered;
  logic                      report_admitted;

  function automatic string seen_key(input stream_t stream, input int unsigned stream_epoch,
                                     input seq_t seq);
    return $sformatf("%0d.%0d.%0d", stream, stream_epoch, seq);
  endfunction

  initial begin
    front_valid = 1'b0;
    front       = '0;
    front_seen  = 1'b0;
    for (int unsigned k = 0; k < STREAMS; k++) epoch[k] = 0;
  end

  assign front_recovered = front_valid && front.rtag_ok && head_active && head_cfg.recovery;
  assign front_repeat = front_seen && !head_reset;
  assign report_admitted = admit_frer_done_valid && admit_frer_done_admitted && front_recovered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent.delete();
      known <= '0;
    end else begin
      if (frer_admit_commit_valid && admit_frer_commit_ready) begin
        sent.push_back(
            '{rtag_ok: frer_admit_commit.meta.rtag_valid && (frer_admit_side.reason == DROP_NONE),
            stream: frer_admit_side.stream, seq: frer_admit_commit.meta.seq_or_tag});
      end
      if (admit_frer_done_valid && sent.size() != 0) begin
        automatic sent_t frame = sent.pop_front();
        if (front_recovered && admit_frer_done_admitted) begin
          if (head_reset) epoch[frame.stream]++;
          admitted_seen[seen_key(frame.stream, epoch[frame.stream], frame.seq)] = 1'b1;
          known[frame.stream] <= 1'b1;
          last_seq[frame.stream] <= frame.seq;
        end
      end
      if (cmd_done && cmd_write) begin
        known[cmd_index[$clog2(STREAMS)-1:0]] <= 1'b0;
        epoch[cmd_index[$clog2(STREAMS)-1:0]]++;
      end
      if (sweep_drain) begin
        known[sweep_stream] <= 1'b0;
        epoch[sweep_stream]++;
      end
    end
    front_valid = (sent.size() != 0);
    front = front_valid ? sent[0] : '0;
    front_seen = front_valid &&
        admitted_seen.exists(seen_key(front.stream, epoch[front.stream], front.seq));
  end

  delivery_once :
  assert property (report_admitted |-> !front_repeat)
  else $error("ptl_frer_chk: stream %0d admitted %0d twice", front.stream, front.seq);

  delivery_order :
  assert property (report_admitted && head_cfg.in_order && known[front.stream] && !head_reset |->
                   $signed(
      front.seq - last_seq[front.stream]
  ) > 0)
  else
    $error(
        "ptl_frer_chk: stream %0d delivered %0d after %0d",
        front.stream,
        front.seq,
        last_seq[front.stream]
    );

endmodule

bind ptl_frer ptl_frer_chk #(
    .STREAMS(STREAMS),
    .WB_DEPTH(WB_DEPTH),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) frer_chk (
    .sweep_stream(sweep_write.stream),
    .head_active (head.active),
    .head_reset  (head.reset),
    .head_cfg    (head.entry.cfg),
    .*
);
