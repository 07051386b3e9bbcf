// Checker for ptl_stats_drops, bound in simulation and proved by its formal harness
module ptl_stats_drops_chk
  import ptl_pkg::*;
#(
    parameter  int unsigned NUM_SRC    = 4,
    parameter  int unsigned PORTS      = NUM_PORTS,
    parameter  int unsigned REASONS    = NUM_DROP_REASONS,
    parameter  int unsigned ACC_W      = 14,
    // Most cycles a flush stays valid, 0 for no bound
    parameter  int unsigned READY_WAIT = 0,
    // Every other counter flushed first, each taking READY_WAIT cycles and the
    // cycle in which the flush register stands empty
    parameter  int unsigned FLUSH_WAIT = PORTS * (REASONS - 1) * (READY_WAIT + 1),
    localparam int unsigned ADDR_W     = 9,
    localparam int unsigned GHOST_W    = ACC_W + 1,
    localparam int unsigned SRC_W      = $clog2(NUM_SRC + 1),
    localparam int unsigned READY_W    = $clog2(READY_WAIT + 2),
    localparam int unsigned WAIT_W     = $clog2(FLUSH_WAIT + 2)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic      [NUM_SRC-1:0] drop_valid,
    input drop_evt_t [NUM_SRC-1:0] drop_evt,
    input logic                    flush_valid,
    input logic      [ ADDR_W-1:0] flush_addr,
    input logic      [  ACC_W-1:0] flush_amount,
    input logic                    flush_ready,
    input logic      [ ADDR_W-1:0] peek_addr,
    input logic      [    ACC_W:0] peek_amount,
    input logic                    overflow
);

  logic flush_named;

  assign flush_named = 32'(flush_addr[8:5]) < PORTS && flush_addr[4:0] != '0 &&
      32'(flush_addr[4:0]) < REASONS;

  // Flush handshake
  logic              held;
  logic [ADDR_W-1:0] held_addr;
  logic [ ACC_W-1:0] held_amount;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held        <= 1'b0;
      held_addr   <= '0;
      held_amount <= '0;
    end else begin
      held        <= flush_valid && !flush_ready;
      held_addr   <= flush_addr;
      held_amount <= flush_amount;
    end
  end

  flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held || (flush_valid && flush_addr == held_addr && flush_amount == held_amount))
  else $error("ptl_stats_drops_chk: flush of %h dropped or changed before it was taken", held_addr);

  flush_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !flush_valid || flush_amount != '0)
  else $error("ptl_stats_drops_chk: flush of %h with amount 0", flush_addr);

  flush_counter :
  assert property (@(posedge clk) disable iff (!rst_n) !flush_valid || flush_named)
  else $error("ptl_stats_drops_chk: flush names no counter (%h)", flush_addr);

  // Accumulator wrap seen
  logic overflowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflowed <= 1'b0;
    end else if (overflow) begin
      overflowed <= 1'b1;
    end
  end

  // Cycles the present flush has waited for flush_ready
  logic [READY_W-1:0] ready_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_waited <= '0;
    end else if (!flush_valid || flush_ready) begin
      ready_waited <= '0;
    end else if (ready_waited != '1) begin
      ready_waited <= ready_waited + 1'b1;
    end
  end

  if (READY_WAIT != 0) begin : gen_ready
    flush_ready_in_time :
    assume property (@(posedge clk) disable iff (!rst_n)
        !flush_valid || flush_ready || ready_waited < READY_W'(READY_WAIT - 1))
    else $error("ptl_stats_drops_chk: flush waited %0d cycles for flush_ready", READY_WAIT);

    no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !overflow)
    else $error("ptl_stats_drops_chk: accumulator overflow");
  end

  // Ghost count per counter of the events no flush has taken
  for (genvar p = 0; p < PORTS; p++) begin : gen_port
    for (genvar r = 1; r < REASONS; r++) begin : gen_reason
      localparam logic [ADDR_W-1:0] ADDR = {PORT_W'(p), 5'(r)};

      logic [  SRC_W-1:0] events;
      logic [GHOST_W-1:0] flushing;
      logic [GHOST_W-1:0] owed;

      always_comb begin
        events = '0;
        for (int d = 0; d < NUM_SRC; d++) begin
          if (drop_valid[d] && drop_evt[d].port == PORT_W'(p) && drop_evt[d].reason == 5'(r)) begin
            events = events + 1'b1;
          end
        end
      end

      assign flushing = (flush_valid && flush_addr == ADDR) ? GHOST_W'(flush_amount) : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed <= '0;
        end else begin
          owed <= owed + GHOST_W'(events) - (flush_ready ? flushing : '0);
        end
      end

      conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          peek_addr != ADDR || overflow || overflowed || owed == GHOST_W'(peek_amount))
      else
        $error("ptl_stats_drops_chk: counter %h shows %0d of %0d events", ADDR, peek_amount, owed);

      // Cycles a non-zero accumulator has gone without a flush
      if (READY_WAIT != 0) begin : gen_wait
        logic [GHOST_W-1:0] accumulated;
        logic               loaded;
        logic [ WAIT_W-1:0] waited;

        assign accumulated = owed - flushing;
        assign loaded      = flush_valid && !held && flush_addr == ADDR;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            waited <= '0;
          end else if (accumulated == '0 || loaded) begin
            waited <= '0;
          end else if (waited != '1) begin
            waited <= waited + 1'b1;
          end
        end

        flushed_in_time :
        assert property (@(posedge clk) disable iff (!rst_n)
            accumulated == '0 || waited <= WAIT_W'(FLUSH_WAIT))
        else $error("ptl_stats_drops_chk: counter %h waits %0d cycles for a flush", ADDR, waited);
      end
    end
  end

endmodule
