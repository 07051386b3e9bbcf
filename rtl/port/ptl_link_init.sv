// Link state and the init handshake. A link that comes out of down, or is
// forced to re-sync, starts a new epoch and exchanges CB_INIT blocks with the
// peer until it receives an acknowledge of its own epoch. Both sides then
// resume with their state if both kept it, and restart at zero otherwise.
module ptl_link_init
  import ptl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      link_active,
    input logic                      core_up,
    input logic                      force_resync,
    input logic                      block_valid,
    // The class field of a block means nothing to the handshake
    /* verilator lint_off UNUSEDSIGNAL */
    input link_cb_t                  block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [LINK_SEQ_W-1:0] expected_seq,
    input logic                      init_taken,

    output logic     [           1:0] link_state,
    output logic                      link_up,
    output logic                      init_pending,
    output link_cb_t                  init_block,
    output logic                      up_kept,
    output logic                      up_restart,
    output logic     [LINK_SEQ_W-1:0] peer_seq
);

  localparam logic [1:0] LINK_DOWN = 2'd0;
  localparam logic [1:0] LINK_INIT = 2'd1;
  localparam logic [1:0] LINK_UP = 2'd2;
  localparam int unsigned REPEAT_W = 10;

  logic [         1:0] state;
  logic [         3:0] epoch;
  logic                kept;
  logic                has_state;
  logic                peer_valid;
  logic [         3:0] peer_epoch;
  logic                answer;
  logic [REPEAT_W-1:0] repeat_timer;

  // Received CB_INIT fields
  logic                init_in;
  logic [         3:0] in_epoch;
  logic                in_kept;
  logic                in_seen;
  logic                in_sender_up;
  logic [         3:0] in_echo;
  logic                went_up;

  assign init_in = block_valid && (block.cb_type == CB_INIT) && link_active;
  assign in_epoch = block.value[15:12];
  assign in_kept = block.flag;
  assign in_seen = block.aux[0];
  assign in_sender_up = block.aux[1];
  assign in_echo = block.aux[7:4];
  assign went_up = (state == LINK_INIT) && init_in && in_seen && (in_echo == epoch) && peer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= LINK_DOWN;
      epoch        <= '0;
      kept         <= 1'b0;
      has_state    <= 1'b0;
      peer_valid   <= 1'b0;
      peer_epoch   <= '0;
      answer       <= 1'b0;
      repeat_timer <= '0;
    end else if (!link_active) begin
      state  <= LINK_DOWN;
      answer <= 1'b0;
      if (!core_up) begin
        has_state <= 1'b0;
      end
    end else if (state == LINK_DOWN || force_resync) begin
      // New epoch; the kept flag stays fixed until the next one
      state        <= LINK_INIT;
      epoch        <= epoch + 1'b1;
      kept         <= has_state && !force_resync;
      has_state    <= has_state && !force_resync;
      peer_valid   <= 1'b0;
      answer       <= 1'b1;
      repeat_timer <= '0;
    end else begin
      if (init_in) begin
        if ((state == LINK_INIT) && in_seen && (in_echo == epoch) && !peer_valid) begin
          // An acknowledge of our epoch before any block of the peer may be a
          // stale answer from before a reset of this domain, so we move on to
          // the next epoch instead of going up
          epoch        <= epoch + 1'b1;
          kept         <= has_state;
          has_state    <= has_state && in_kept;
          peer_valid   <= 1'b1;
          peer_epoch   <= in_epoch;
          answer       <= 1'b1;
          repeat_timer <= '0;
        end else if (state == LINK_INIT) begin
          peer_valid <= 1'b1;
          peer_epoch <= in_epoch;
          answer     <= 1'b1;
          // A restart is certain now, so old state is never offered again
          if (!in_kept) begin
            has_state <= 1'b0;
          end
          if (went_up) begin
            state     <= LINK_UP;
            has_state <= 1'b1;
          end
        end else if (peer_valid && in_seen && (in_epoch == peer_epoch)) begin
          if (!in_sender_up) begin
            answer <= 1'b1;
          end
        end else begin
          // The peer started a new re-sync, so we start one too
          state        <= LINK_INIT;
          epoch        <= epoch + 1'b1;
          kept         <= has_state;
          has_state    <= has_state && in_kept;
          peer_valid   <= 1'b1;
          peer_epoch   <= in_epoch;
          answer       <= 1'b1;
          repeat_timer <= '0;
        end
      end else if (init_taken) begin
        answer <= 1'b0;
      end

      if (state == LINK_INIT) begin
        repeat_timer <= repeat_timer + 1'b1;
        if (repeat_timer == '1) begin
          answer <= 1'b1;
        end
      end
    end
  end

  assign link_state   = state;
  assign link_up      = (state == LINK_UP);
  assign init_pending = answer && link_active;

  always_comb begin
    init_block         = '0;
    init_block.cb_type = CB_INIT;
    init_block.flag    = kept;
    init_block.aux     = {peer_valid ? peer_epoch : 4'h0, 2'b00, state == LINK_UP, peer_valid};
    init_block.value   = {epoch, expected_seq};
  end

  // Outcome of the handshake, from the two kept flags
  assign up_kept    = went_up && kept && in_kept;
  assign peer_seq   = block.value[LINK_SEQ_W-1:0];
  assign up_restart = went_up && !(kept && in_kept);

endmodule
