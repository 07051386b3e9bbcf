// Drop counts of the port bank, kept in one accumulator per port and reason
// so that a drop source never waits. Each cycle every accumulator adds the
// events that name it. A flusher picks the non-zero accumulators round robin,
// ports first and reasons within a port, and moves one value at a time
// through the flush register into the drop bank.
module ptl_stats_drops
  import ptl_pkg::*;
#(
    parameter  int unsigned NUM_SRC = 4,
    parameter  int unsigned PORTS   = NUM_PORTS,
    parameter  int unsigned REASONS = NUM_DROP_REASONS,
    // 231 flushes of at most 5 cycles at 4 events a cycle fill 4,620 of 16,383
    parameter  int unsigned ACC_W   = 14,
    localparam int unsigned ADDR_W  = 9
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [NUM_SRC-1:0] drop_valid,
    // Only the port and reason are counted here
    /* verilator lint_off UNUSEDSIGNAL */
    input  drop_evt_t [NUM_SRC-1:0] drop_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    flush_valid,
    output logic      [ ADDR_W-1:0] flush_addr,
    output logic      [  ACC_W-1:0] flush_amount,
    input  logic                    flush_ready,
    input  logic      [ ADDR_W-1:0] peek_addr,
    output logic      [    ACC_W:0] peek_amount,
    output logic                    overflow
);

  localparam int unsigned REASON_W = ADDR_W - PORT_W;
  localparam int unsigned SLOTS = REASONS - 1;
  localparam int unsigned STEP_W = $unsigned($clog2(NUM_SRC + 1));
  localparam logic [ACC_W-1:0] ACC_MAX = '1;

  // Events per accumulator
  logic [PORTS-1:0][SLOTS-1:0][STEP_W-1:0] step;

  always_comb begin
    step = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned r = 0; r < SLOTS; r++) begin
        for (int unsigned d = 0; d < NUM_SRC; d++) begin
          if (drop_valid[d] && drop_evt[d].port == PORT_W'(p) &&
              drop_evt[d].reason == REASON_W'(r + 1)) begin
            step[p][r] = step[p][r] + 1'b1;
          end
        end
      end
    end
  end

  // Pick stage
  logic                           pick_valid;
  logic [   PORTS-1:0][SLOTS-1:0] pick_onehot;
  logic [  PORT_W-1:0]            pick_port;
  logic [REASON_W-1:0]            pick_reason;
  logic [   PORTS-1:0][SLOTS-1:0] pending;
  logic [   PORTS-1:0][SLOTS-1:0] candidate;
  logic [   PORTS-1:0]            port_candidate;
  logic [   PORTS-1:0]            port_grant;
  logic [   PORTS-1:0][SLOTS-1:0] reason_grant;
  logic [   PORTS-1:0][SLOTS-1:0] grant_onehot;
  logic [  PORT_W-1:0]            grant_port;
  logic [REASON_W-1:0]            grant_reason;
  logic                           move;
  logic                           pick_open;

  // The flush register is loaded only when empty, which keeps flush_ready
  // away from the accumulators at the cost of a bubble per flush
  assign move      = pick_valid && !flush_valid;
  assign pick_open = !pick_valid || move;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      candidate[p]      = pending[p] & ~(pick_valid ? pick_onehot[p] : '0);
      port_candidate[p] = candidate[p] != '0;
    end
  end

  ptl_rr_arb #(
      .N(PORTS)
  ) port_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_candidate),
      .advance(pick_open),
      .grant  (port_grant)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port_arb
    ptl_rr_arb #(
        .N(SLOTS)
    ) reason_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (candidate[p]),
        .advance(pick_open && port_grant[p]),
        .grant  (reason_grant[p])
    );
  end

  always_comb begin
    grant_onehot = '0;
    grant_port   = '0;
    grant_reason = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (port_grant[p]) begin
        grant_onehot[p] = reason_grant[p];
        grant_port      = PORT_W'(p);
      end
      for (int unsigned r = 0; r < SLOTS; r++) begin
        if (port_grant[p] && reason_grant[p][r]) begin
          grant_reason = REASON_W'(r + 1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid  <= 1'b0;
      pick_onehot <= '0;
      pick_port   <= '0;
      pick_reason <= '0;
    end else if (pick_open) begin
      pick_valid  <= port_grant != '0;
      pick_onehot <= grant_onehot;
      pick_port   <= grant_port;
      pick_reason <= grant_reason;
    end
  end

  // Accumulators
  logic [PORTS-1:0][SLOTS-1:0][ACC_W-1:0] acc;
  logic [PORTS-1:0][SLOTS-1:0]            wrap;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar r = 0; r < SLOTS; r++) begin : g_reason
      logic           clear;
      logic [ACC_W:0] sum;

      assign clear      = move && pick_onehot[p][r];
      assign sum        = {1'b0, clear ? '0 : acc[p][r]} + (ACC_W + 1)'(step[p][r]);
      assign wrap[p][r] = sum[ACC_W];

      // A wrap saturates, so the accumulator stays non-zero while pending
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc[p][r] <= '0;
        end else if (clear || step[p][r] != '0) begin
          acc[p][r] <= wrap[p][r] ? ACC_MAX : sum[ACC_W-1:0];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending[p][r] <= 1'b0;
        end else begin
          pending[p][r] <= (pending[p][r] && !clear) || step[p][r] != '0;
        end
      end
    end
  end

  assign overflow = wrap != '0;

  // Flush register
  logic [ACC_W-1:0] picked_amount;

  always_comb begin
    picked_amount = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned r = 0; r < SLOTS; r++) begin
        if (pick_onehot[p][r]) picked_amount |= acc[p][r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid <= 1'b0;
    end else if (flush_valid && flush_ready) begin
      flush_valid <= 1'b0;
    end else if (move) begin
      flush_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      flush_addr   <= {pick_port, pick_reason};
      flush_amount <= picked_amount;
    end
  end

  // Pending count of one counter
  logic [ACC_W-1:0] peek_acc;

  always_comb begin
    peek_acc = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned r = 0; r < SLOTS; r++) begin
        if (peek_addr == {PORT_W'(p), REASON_W'(r + 1)}) peek_acc = acc[p][r];
      end
    end
  end

  assign peek_amount = (ACC_W + 1)'(peek_acc) +
      ((flush_valid && flush_addr == peek_addr) ? (ACC_W + 1)'(flush_amount) : '0);

endmodule
