// Circular queue of the FRER flight entries, held in a 1R1W RAM behind two
// output registers. An entry pushed while nothing older waits in the RAM goes
// straight to an output register, so a queue that is popped every cycle adds
// no latency. Otherwise the entries are read back in order, one read a cycle,
// and a read is only issued when its word will find a free output register.
module ptl_frer_queue #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 1,
    localparam int unsigned LEVEL_W = $unsigned($clog2(DEPTH + 1))
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    input  logic             pop,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned OUT_SLOTS = 2;

  logic [ ADDR_W-1:0] write_ptr;
  logic [ ADDR_W-1:0] read_ptr;
  logic [LEVEL_W-1:0] unread;
  logic [        1:0] out_count;
  logic               read_pending;
  logic [  WIDTH-1:0] out_slot     [OUT_SLOTS];

  logic               bypass;
  logic               read;
  logic               load;
  logic [  WIDTH-1:0] load_data;
  logic [        1:0] kept;
  logic [  WIDTH-1:0] ram_rdata;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Slot moves
  assign kept = out_count - 2'(pop);
  assign bypass = push && (unread == '0) && !read_pending && (kept < 2'(OUT_SLOTS));
  assign read = (unread != '0) && (32'(kept) + 32'(read_pending) < OUT_SLOTS);
  assign load = read_pending || bypass;
  assign load_data = read_pending ? ram_rdata : push_data;

  // A word written in this cycle is read in the next one at the earliest,
  // because the RAM returns the old word on a collision. A queue no deeper
  // than its output registers always bypasses and needs no RAM.
  if (DEPTH > OUT_SLOTS) begin : g_ram
    ptl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (read),
        .rd_addr(read_ptr),
        .rd_data(ram_rdata),
        .wr_en  (push && !bypass),
        .wr_addr(write_ptr),
        .wr_data(push_data)
    );
  end else begin : g_no_ram
    assign ram_rdata = '0;
  end

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      unread       <= '0;
      out_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (read || bypass) begin
        read_ptr <= next_ptr(read_ptr);
      end
      unread       <= unread + LEVEL_W'(push && !bypass) - LEVEL_W'(read);
      out_count    <= kept + 2'(load);
      read_pending <= read;
    end
  end

  // Output registers, oldest in slot 0
  always_ff @(posedge clk) begin
    if (pop && (out_count == 2'd2)) begin
      out_slot[0] <= out_slot[1];
    end
    if (load && (kept == 2'd0)) begin
      out_slot[0] <= load_data;
    end
    if (load && (kept == 2'd1)) begin
      out_slot[1] <= load_data;
    end
  end

  assign out_valid = (out_count != '0);
  assign out_data  = out_slot[0];

endmodule
