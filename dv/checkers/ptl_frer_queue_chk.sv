// Checker for ptl_frer_queue
module ptl_frer_queue_chk #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic               out_valid,
    input logic [  WIDTH-1:0] out_data,
    input logic [LEVEL_W-1:0] unread,
    input logic [        1:0] out_count,
    input logic               read_pending
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [LEVEL_W:0] level;

  assign level = (LEVEL_W + 1)'(unread) + (LEVEL_W + 1)'(read_pending) + (LEVEL_W + 1)'(out_count);

  // Bounds
  no_overflow :
  assert property (push |-> (32'(level) < DEPTH) || pop)
  else $error("ptl_frer_queue_chk: push into a full queue");

  level_bound :
  assert property (32'(level) <= DEPTH)
  else $error("ptl_frer_queue_chk: %0d entries in a queue of %0d", level, DEPTH);

  no_underflow :
  assert property (pop |-> out_valid)
  else $error("ptl_frer_queue_chk: pop without an entry in the output register");

  slots_bound :
  assert property (32'(out_count) + 32'(read_pending) <= 2)
  else $error("ptl_frer_queue_chk: read issued without a free output register");

  // Nothing waits in the RAM while an output register is free
  no_gap :
  assert property ((unread != '0) && !read_pending |-> out_count == 2'd2 || $past(push))
  else $error("ptl_frer_queue_chk: entry left in the RAM with an output register free");

  head_stable :
  assert property (out_valid && !pop |=> out_valid && $stable(out_data))
  else $error("ptl_frer_queue_chk: head changed without a pop");

  // Order against a queue model
  logic [WIDTH-1:0] model[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && out_valid) begin
        if (model.size() == 0) begin
          $error("ptl_frer_queue_chk: pop with the model empty");
        end else begin
          if (out_data !== model[0]) begin
            $error("ptl_frer_queue_chk: head %h, expected %h", out_data, model[0]);
          end
          void'(model.pop_front());
        end
      end
      if (push) begin
        model.push_back(push_data);
      end
    end
  end

endmodule

bind ptl_frer_queue ptl_frer_queue_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) frer_queue_chk (.*);
