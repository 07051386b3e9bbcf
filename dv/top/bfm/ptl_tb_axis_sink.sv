// AXI4-Stream sink for the hub host port, with random backpressure
`timescale 1ns / 1ps

module ptl_tb_axis_sink
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
#(
    parameter int SLOT   = HOST_PORT,
    parameter int USER_W = HOST_TUSER_OUT_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              hold,
    input  logic [      63:0] tdata,
    input  logic [       7:0] tkeep,
    input  logic              tlast,
    input  logic [USER_W-1:0] tuser,
    input  logic              tvalid,
    output logic              tready
);

  bytes_t                       collected;
  bit                           in_frame;
  host_tuser_out_t              first_user;
  realtime                      start_time;
  bit                           held_valid;
  logic            [      63:0] held_data;
  logic            [       7:0] held_keep;
  logic                         held_last;
  logic            [USER_W-1:0] held_user;
  logic            [USER_W-1:0] first_raw;

  function automatic bit keep_contiguous(input logic [7:0] keep);
    bit seen_zero;
    seen_zero = 0;
    for (int lane = 0; lane < 8; lane++) begin
      if (!keep[lane]) seen_zero = 1;
      else if (seen_zero) return 0;
    end
    return keep[0];
  endfunction

  // The first beat carries the sideband. Only rsvd[0] may be set later, on
  // the last beat, where it marks a poisoned frame.
  function automatic void take_beat();
    tb_frame         frame;
    host_tuser_out_t user;
    bit              poisoned;
    user = host_tuser_out_t'(HOST_TUSER_OUT_W'(tuser));
    poisoned = 0;
    if (!keep_contiguous(tkeep))
      tb_error($sformatf("host: tkeep %b is not contiguous from byte 0", tkeep));
    if (!tlast && tkeep != 8'hFF) tb_error($sformatf("host: partial tkeep %b before tlast", tkeep));
    if (!in_frame) begin
      in_frame = 1;
      collected.delete();
      first_user = host_tuser_out_t'(HOST_TUSER_OUT_W'(tuser));
      first_raw  = tuser;
      start_time = $realtime;
    end else if (USER_W == HOST_TUSER_OUT_W) begin
      poisoned = tlast && user.rsvd[0];
      user.rsvd[0] = 1'b0;
      if (user != '0) tb_error($sformatf("host: tuser %h on a beat after the first", tuser));
    end
    for (int lane = 0; lane < 8; lane++) if (tkeep[lane]) collected.push_back(tdata[8*lane+:8]);
    if (tlast) begin
      frame = new();
      frame.data = collected;
      frame.out_port = HOST_PORT;
      frame.in_port = first_user.in_port;
      frame.tclass = first_user.tclass;
      frame.tuser = 64'(first_raw);
      if (USER_W == HOST_TUSER_IN_W) begin
        host_tuser_in_t in_user;
        in_user = host_tuser_in_t'(first_raw);
        frame.directed = in_user.directed;
        frame.dest_mask = in_user.dest_mask;
        frame.class_valid = in_user.class_valid;
        frame.tclass = in_user.tclass;
      end
      frame.t_first  = start_time;
      frame.t_last   = $realtime;
      frame.poisoned = poisoned;
      void'(get_tag(frame.data, frame.id));
      rx_queue[SLOT].push_back(frame);
      in_frame = 0;
    end
  endfunction

  // Sampled on the falling edge, tready changes after the rising edge
  initial begin
    tready = 1'b0;
    in_frame = 0;
    held_valid = 0;
    forever begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        in_frame   = 0;
        held_valid = 0;
      end else begin
        if (held_valid && tvalid !== 1'b1)
          tb_error("host: tvalid dropped before the beat was taken");
        if (held_valid && tvalid === 1'b1 &&
            (tdata !== held_data || tkeep !== held_keep || tlast !== held_last || tuser !== held_user))
          tb_error("host: payload changed while tvalid waited for tready");
        if (tvalid === 1'b1 && tready === 1'b1) begin
          take_beat();
          held_valid = 0;
        end else begin
          held_valid = tvalid === 1'b1;
          held_data  = tdata;
          held_keep  = tkeep;
          held_last  = tlast;
          held_user  = tuser;
        end
      end
      @(posedge clk);
      tready <= rst_n === 1'b1 && hold !== 1'b1 && !rand_pct(axis_stall_pct);
    end
  end

endmodule
