// Checker for ptl_fifo
module ptl_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               full,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Overflow and underflow
  no_overflow :
  assert property (push |-> !full)
  else $error("ptl_fifo_chk: push while full");

  no_underflow :
  assert property (pop |-> !empty)
  else $error("ptl_fifo_chk: pop while empty");

  // Flags follow the count
  count_range :
  assert property (count <= COUNT_W'(DEPTH))
  else $error("ptl_fifo_chk: count %0d over depth", count);

  full_flag :
  assert property (full == (count == COUNT_W'(DEPTH)))
  else $error("ptl_fifo_chk: full disagrees with count");

  empty_flag :
  assert property (empty == (count == '0))
  else $error("ptl_fifo_chk: empty disagrees with count");

  // The head only changes on a pop
  head_stable :
  assert property (!empty && !pop |=> !empty && $stable(pop_data))
  else $error("ptl_fifo_chk: head changed without a pop");

  // Data order against a queue model
  logic [WIDTH-1:0] model[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && !empty) begin
        if (model.size() == 0) begin
          $error("ptl_fifo_chk: pop with the model empty");
        end else begin
          if (pop_data !== model[0]) begin
            $error("ptl_fifo_chk: popped %h, expected %h", pop_data, model[0]);
          end
          void'(model.pop_front());
        end
      end
      if (push && !full) begin
        model.push_back(push_data);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && (int'(count) != model.size())) begin
      $error("ptl_fifo_chk: count %0d, model holds %0d", count, model.size());
    end
  end

endmodule
