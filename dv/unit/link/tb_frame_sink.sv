// Crossing model for the link unit tests: words wait unpublished until a
// commit, a discard drops them, and published words leave at a random rate
module tb_frame_sink
  import ptl_pkg::*;
#(
    parameter int unsigned ADDR_W = 6
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  int unsigned            drain_pct,
    input  logic                   in_valid,
    input  xword_t                 in_word,
    output logic                   in_ready,
    input  logic                   in_commit,
    input  logic                   in_discard,
    output logic        [ADDR_W:0] in_free,
    output logic                   out_valid,
    output xword_t                 out_word
);

  localparam int unsigned DEPTH = 1 << ADDR_W;

  xword_t      pending         [$];
  xword_t      published       [$];
  int unsigned pending_count;
  int unsigned published_count;

  assign in_ready = rst_n && (pending_count + published_count < DEPTH);
  assign in_free  = rst_n ? (ADDR_W + 1)'(DEPTH - published_count) : '0;

  // Either side's reset empties the crossing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      published.delete();
      pending_count   <= 0;
      published_count <= 0;
      out_valid       <= 1'b0;
    end else begin
      bit taken;
      taken = in_valid && (in_discard ? (published.size() < DEPTH) : in_ready);
      if (in_discard) pending.delete();
      if (taken) pending.push_back(in_word);
      if (in_commit) begin
        foreach (pending[i]) published.push_back(pending[i]);
        pending.delete();
      end
      out_valid <= 1'b0;
      if (published.size() != 0 && ($urandom % 100) < drain_pct) begin
        out_word  <= published.pop_front();
        out_valid <= 1'b1;
      end
      pending_count   <= pending.size();
      published_count <= published.size();
    end
  end

  initial begin
    pending_count   = 0;
    published_count = 0;
  end

endmodule
