// AXI4-Stream source toward the hub host port, with random gaps
`timescale 1ns / 1ps

module ptl_tb_axis_source
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
#(
    parameter int SLOT   = HOST_PORT,
    parameter int USER_W = HOST_TUSER_IN_W
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [      63:0] tdata,
    output logic [       7:0] tkeep,
    output logic              tlast,
    output logic [USER_W-1:0] tuser,
    output logic              tvalid,
    input  logic              tready
);

  int unsigned frames_sent;
  tb_frame     current;
  int          beat;

  // A source with the wider sideband plays the hub side of the port
  function automatic logic [USER_W-1:0] user_of(input tb_frame frame);
    host_tuser_in_t  user;
    host_tuser_out_t hub_user;
    if (USER_W == HOST_TUSER_OUT_W) begin
      hub_user = '0;
      hub_user.in_port = port_t'(frame.in_port);
      hub_user.tclass = class_t'(frame.tclass);
      return USER_W'(hub_user);
    end
    user = '0;
    user.directed = frame.directed;
    user.dest_mask = NUM_NET_PORTS'(frame.dest_mask);
    user.class_valid = frame.class_valid;
    user.tclass = class_t'(frame.tclass);
    user.ts_req = frame.ts_req;
    user.ts_tag = 8'(frame.ts_tag);
    return USER_W'(user);
  endfunction

  // Beats are driven after a rising edge and tready is sampled on the
  // falling edge, so the handshake never depends on process order.
  initial begin
    logic [63:0] data;
    logic [ 7:0] keep;
    int          beats;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tuser = '0;
    tvalid = 1'b0;
    frames_sent = 0;
    current = null;
    beat = 0;
    @(posedge clk);
    forever begin
      // The source shares the host reset. A frame cut by it may be lost,
      // and it is offered again from its start once the reset ends.
      if (rst_n !== 1'b1) begin
        if (current != null && beat != 0) lost_queue[SLOT].push_back(current);
        beat = 0;
        tvalid <= 1'b0;
        @(posedge clk);
        continue;
      end
      if (current == null && tx_queue[SLOT].size() != 0) begin
        current = tx_queue[SLOT][0];
        beat = 0;
      end
      if (current != null && !rand_pct(axis_idle_pct)) begin
        beats = (current.data.size() + 7) / 8;
        data  = '0;
        keep  = '0;
        for (int lane = 0; lane < 8; lane++) begin
          if (8 * beat + lane < current.data.size()) begin
            data[8*lane+:8] = current.data[8*beat+lane];
            keep[lane] = 1'b1;
          end
        end
        tdata  <= data;
        tkeep  <= keep;
        tlast  <= beat == beats - 1;
        tuser  <= beat == 0 ? user_of(current) : '0;
        tvalid <= 1'b1;
        if (beat == 0) current.t_first = $realtime;
        do @(negedge clk); while (tready !== 1'b1 && rst_n === 1'b1);
        if (rst_n !== 1'b1) continue;
        beat++;
        if (beat == beats) begin
          current.t_last = $realtime;
          void'(tx_queue[SLOT].pop_front());
          current = null;
          frames_sent++;
        end
      end else begin
        tvalid <= 1'b0;
      end
      @(posedge clk);
    end
  end

endmodule
