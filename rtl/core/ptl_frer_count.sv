// Per-stream counter events of the stream filter and FRER, one a cycle
module ptl_frer_count
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        psfp_count_valid,
    input  psfp_count_t psfp_count,
    output logic        count_psfp_ready,

    input  logic        frer_count_valid,
    input  frer_count_t frer_count,
    output logic        count_frer_ready,

    output logic        stream_stats_count_valid,
    output logic [15:0] stream_stats_count_index,
    output logic [15:0] stream_stats_count_amount,
    input  logic        stats_stream_count_ready
);

  localparam int unsigned PSFP_EVENTS = 2;
  localparam int unsigned FRER_EVENTS = 4;

  logic [PSFP_EVENTS-1:0] psfp_sent;
  logic [FRER_EVENTS-1:0] frer_sent;
  logic [PSFP_EVENTS-1:0] psfp_left;
  logic [FRER_EVENTS-1:0] frer_left;
  logic [PSFP_EVENTS-1:0] psfp_pick;
  logic [FRER_EVENTS-1:0] frer_pick;
  logic                   frer_turn;
  logic                   output_free;
  logic                   take_frer;
  logic                   take_psfp;
  logic                   emit;
  logic [           15:0] emit_index;
  logic [           15:0] emit_amount;

  // Records wait in place while the count output is held
  assign output_free = !stream_stats_count_valid || stats_stream_count_ready;

  always_comb begin
    psfp_left = psfp_count_valid ? ({psfp_count.yellow, psfp_count.matched} & ~psfp_sent) : '0;
    frer_left = frer_count_valid ? ({frer_count.latent, frer_count.reset, frer_count.lost != '0,
                                     frer_count.passed} & ~frer_sent) : '0;
    psfp_pick = psfp_left & (~psfp_left + 1'b1);
    frer_pick = frer_left & (~frer_left + 1'b1);

    take_frer = output_free && (frer_left != '0) && (frer_turn || (psfp_left == '0));
    take_psfp = output_free && (psfp_left != '0) && !take_frer;
    emit = take_frer || take_psfp;

    emit_index = '0;
    emit_amount = 16'd1;
    if (take_frer) begin
      if (frer_pick[0]) emit_index = stream_count_index(frer_count.stream, COUNT_PASSED);
      if (frer_pick[1]) begin
        emit_index  = stream_count_index(frer_count.stream, COUNT_LOST);
        emit_amount = frer_count.lost;
      end
      if (frer_pick[2]) emit_index = stream_count_index(frer_count.stream, COUNT_RESETS);
      if (frer_pick[3]) emit_index = stream_count_index(frer_count.stream, COUNT_LATENT);
    end else begin
      if (psfp_pick[0]) emit_index = stream_count_index(psfp_count.stream, COUNT_MATCHED);
      if (psfp_pick[1]) emit_index = stream_count_index(psfp_count.stream, COUNT_YELLOW);
    end

    // A record leaves with its last event, and an empty one at once
    count_frer_ready = frer_count_valid && ((frer_left & ~(take_frer ? frer_pick : '0)) == '0);
    count_psfp_ready = psfp_count_valid && ((psfp_left & ~(take_psfp ? psfp_pick : '0)) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psfp_sent                <= '0;
      frer_sent                <= '0;
      frer_turn                <= 1'b0;
      stream_stats_count_valid <= 1'b0;
    end else begin
      psfp_sent <= count_psfp_ready ? '0 : (psfp_sent | (take_psfp ? psfp_pick : '0));
      frer_sent <= count_frer_ready ? '0 : (frer_sent | (take_frer ? frer_pick : '0));
      if (emit) begin
        frer_turn <= !take_frer;
      end
      stream_stats_count_valid <= emit || !output_free;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      stream_stats_count_index  <= emit_index;
      stream_stats_count_amount <= emit_amount;
    end
  end

endmodule
