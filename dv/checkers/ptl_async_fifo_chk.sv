// Checker for ptl_async_fifo
module ptl_async_fifo_chk #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned ADDR_W = 4,
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_ready,
    input logic [PTR_W-1:0] wr_free,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_ready,
    input logic [PTR_W-1:0] rd_avail,
    input logic [PTR_W-1:0] wr_gray,
    input logic [PTR_W-1:0] rd_gray,
    input logic             wr_side_rst_n,
    input logic             rd_side_rst_n
);

  localparam int unsigned DEPTH = 1 << ADDR_W;

  logic both_rst_n;
  logic wr_started;
  logic rd_started;

  assign both_rst_n = wr_rst_n && rd_rst_n;

  // Checks start with the first clock edge that sees a reset, because a
  // random start state is only cleared by that edge in simulation
  initial begin
    wr_started = 1'b0;
    rd_started = 1'b0;
  end

  always @(posedge wr_clk) begin
    if (!both_rst_n) wr_started <= 1'b1;
  end

  always @(posedge rd_clk) begin
    if (!both_rst_n) rd_started <= 1'b1;
  end

  // Nothing is ready while either side is in reset
  wr_blocked_in_reset :
  assert property (@(posedge wr_clk) wr_started && !both_rst_n |-> !wr_ready)
  else $error("ptl_async_fifo_chk: wr_ready during a reset");

  rd_blocked_in_reset :
  assert property (@(posedge rd_clk) rd_started && !both_rst_n |-> !rd_valid)
  else $error("ptl_async_fifo_chk: rd_valid during a reset");

  // Counts stay within the depth and match the flags
  wr_free_range :
  assert property (@(posedge wr_clk) wr_started |-> wr_free <= PTR_W'(DEPTH))
  else $error("ptl_async_fifo_chk: wr_free %0d over depth", wr_free);

  wr_ready_free :
  assert property (@(posedge wr_clk) disable iff (!both_rst_n)
                   wr_started |-> wr_ready == (wr_free != '0))
  else $error("ptl_async_fifo_chk: wr_ready disagrees with wr_free");

  rd_avail_range :
  assert property (@(posedge rd_clk) rd_started |-> rd_avail <= PTR_W'(DEPTH))
  else $error("ptl_async_fifo_chk: rd_avail %0d over depth", rd_avail);

  rd_valid_avail :
  assert property (@(posedge rd_clk) disable iff (!both_rst_n)
                   rd_started |-> rd_valid == (rd_avail != '0))
  else $error("ptl_async_fifo_chk: rd_valid disagrees with rd_avail");

  // Crossing pointers change one bit per edge outside reset
  wr_gray_one_bit :
  assert property (@(posedge wr_clk) wr_started && wr_side_rst_n && $past(
      wr_side_rst_n
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("ptl_async_fifo_chk: write gray pointer moved by more than one bit");

  rd_gray_one_bit :
  assert property (@(posedge rd_clk) rd_started && rd_side_rst_n && $past(
      rd_side_rst_n
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else $error("ptl_async_fifo_chk: read gray pointer moved by more than one bit");

  // Valid and payload hold until taken, on both sides
  wr_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
                   wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ))
  else $error("ptl_async_fifo_chk: writer dropped or changed an offered word");

  rd_hold :
  assert property (@(posedge rd_clk) disable iff (!both_rst_n)
                   rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("ptl_async_fifo_chk: offered word dropped or changed");

  // Data order against a queue model, emptied by either reset
  logic [WIDTH-1:0] model[$];

  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    model.delete();
  end

  always @(posedge wr_clk) begin
    if (both_rst_n && (DEPTH - model.size() < int'(wr_free))) begin
      $error("ptl_async_fifo_chk: wr_free %0d, model holds %0d", wr_free, model.size());
    end
    if (both_rst_n && wr_valid && wr_ready) begin
      model.push_back(wr_data);
    end
  end

  always @(posedge rd_clk) begin
    if (both_rst_n && (int'(rd_avail) > model.size())) begin
      $error("ptl_async_fifo_chk: rd_avail %0d, model holds %0d", rd_avail, model.size());
    end
    if (both_rst_n && rd_valid && rd_ready) begin
      if (model.size() == 0) begin
        $error("ptl_async_fifo_chk: read with the model empty");
      end else begin
        if (rd_data !== model[0]) begin
          $error("ptl_async_fifo_chk: read %h, expected %h", rd_data, model[0]);
        end
        void'(model.pop_front());
      end
    end
  end

endmodule
