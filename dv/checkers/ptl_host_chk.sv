// Assertions for ptl_host, bound into its instance
module ptl_host_chk
  import ptl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axis_tready,
    input logic   [       WORD_BITS-1:0] m_axis_tdata,
    input logic   [                 7:0] m_axis_tkeep,
    input logic                          m_axis_tlast,
    input logic   [HOST_TUSER_OUT_W-1:0] m_axis_tuser,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic                          port_xing_in_valid,
    input xword_t                        port_xing_in_word,
    input logic                          xing_port_in_ready,
    input logic                          xing_port_core_up
);

  // No transfer into a port whose core is down
  a_s_ready_core_down :
  assert property (@(posedge clk) !rst_n || !xing_port_core_up |-> !s_axis_tready);

  // Master holds a beat until it is taken
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  a_m_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tkeep inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF});

  a_m_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 8'hFF);

  // Sideband only on the first beat, apart from the bad-frame flag on tlast
  logic m_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_first <= 1'b1;
    end else if (m_axis_tvalid && m_axis_tready) begin
      m_first <= m_axis_tlast;
    end
  end

  a_m_tuser_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_first |-> m_axis_tuser[HOST_TUSER_OUT_W-4:0] == '0);

  // A copy open on m_axis when the core goes down ends with the flagged
  // one-byte beat, however long tready is held low
  logic m_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_cut <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
      m_cut <= 1'b0;
    end else if (!xing_port_core_up && (m_axis_tvalid ? !m_axis_tlast : !m_first)) begin
      m_cut <= 1'b1;
    end
  end

  a_m_cut_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tlast && m_cut |->
      m_axis_tuser[HOST_TUSER_OUT_W-3] && m_axis_tkeep == 8'h01);

  // Ingress words hold until taken, unless the core went down
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_xing_in_valid && !xing_port_in_ready && xing_port_core_up |=>
      !xing_port_core_up || (port_xing_in_valid && $stable(
      port_xing_in_word
  )));

  logic in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (!xing_port_core_up) begin
      in_frame <= 1'b0;
    end else if (port_xing_in_valid && xing_port_in_ready) begin
      in_frame <= port_xing_in_word.sof || (in_frame && !port_xing_in_word.eof);
    end
  end

  a_in_sof_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_xing_in_valid && xing_port_in_ready && port_xing_in_word.sof |-> !in_frame);

  a_in_data_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_xing_in_valid && xing_port_in_ready && !port_xing_in_word.sof |-> in_frame);

endmodule

bind ptl_host ptl_host_chk u_ptl_host_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_tready     (s_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tkeep      (m_axis_tkeep),
    .m_axis_tlast      (m_axis_tlast),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .port_xing_in_valid(port_xing_in_valid),
    .port_xing_in_word (port_xing_in_word),
    .xing_port_in_ready(xing_port_in_ready),
    .xing_port_core_up (xing_port_core_up)
);
