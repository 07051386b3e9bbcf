// Checker for ptl_regs: APB response rules, the four-phase crossing and unit requests
module ptl_regs_chk
  import ptl_pkg::*;
#(
    parameter int unsigned REG_UNITS = 10
) (
    input logic                     apb_clk,
    input logic                     apb_rst_n,
    input logic                     apb_psel,
    input logic                     apb_penable,
    input logic                     apb_pready,
    input logic                     apb_pslverr,
    input logic                     core_clk,
    input logic                     core_rst_n,
    input logic                     apb_req,
    input logic                     apb_ack,
    input logic                     apb_core_ready,
    input logic                     core_req,
    input logic                     core_ack,
    input reg_req_t [REG_UNITS-1:0] regs_unit_req
);

  logic [REG_UNITS-1:0] unit_valid;

  always_comb begin
    for (int unsigned u = 0; u < REG_UNITS; u++) unit_valid[u] = regs_unit_req[u].valid;
  end

  // APB responses
  ready_in_access :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n)
                   apb_pready |-> apb_psel && apb_penable)
  else $error("ptl_regs_chk: pready outside an access phase");

  ready_pulse :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) apb_pready |=> !apb_pready)
  else $error("ptl_regs_chk: pready held for a second cycle");

  error_with_ready :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) apb_pslverr |-> apb_pready)
  else $error("ptl_regs_chk: pslverr without pready");

  // No answer until the synchronizers have refilled after an APB reset
  logic [1:0] refill_edges;

  always_ff @(posedge apb_clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      refill_edges <= '0;
    end else if (refill_edges != 2'd3) begin
      refill_edges <= refill_edges + 1'b1;
    end
  end

  quiet_after_reset :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) refill_edges != 2'd3 |-> !apb_pready)
  else $error("ptl_regs_chk: answer before the crossing refilled after an APB reset");

  // Four-phase request and acknowledge
  request_after_release :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) $rose(apb_req) |-> !apb_ack)
  else $error("ptl_regs_chk: request raised before the last acknowledge fell");

  request_held :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) $fell(
      apb_req
  ) |-> $past(
      apb_ack
  ) || !$past(
      apb_core_ready
  ))
  else $error("ptl_regs_chk: request dropped before its acknowledge");

  // An APB reset can drop the request under an access the core has taken,
  // so the acknowledge needs a request seen since the last one, not a live one
  logic request_seen;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      request_seen <= 1'b0;
    end else if (core_req && !core_ack) begin
      request_seen <= 1'b1;
    end else if (core_ack) begin
      request_seen <= 1'b0;
    end
  end

  acknowledge_on_request :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $rose(
      core_ack
  ) |-> $past(
      request_seen
  ))
  else $error("ptl_regs_chk: acknowledge without a request");

  acknowledge_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $fell(core_ack) |-> !core_req)
  else $error("ptl_regs_chk: acknowledge dropped while the request is up");

  // Unit requests are single pulses to one unit
  one_unit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(unit_valid))
  else $error("ptl_regs_chk: several units requested at once");

  request_pulse :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   unit_valid != '0 |=> unit_valid == '0)
  else $error("ptl_regs_chk: unit request held for a second cycle");

endmodule
