// Host stream port in the host_clk domain. Frames from the host CPU enter the
// ingress crossing behind a metadata word made from their tuser sideband,
// and frames for the host leave with the ingress port, class and full receive
// timestamp in tuser. Both directions are flow controlled, so neither drops
// a word.
module ptl_host
  import ptl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Core reset, released on clk
    input logic keep_rst_n,

    // Host to hub
    input  logic [      WORD_BITS-1:0] s_axis_tdata,
    input  logic [                7:0] s_axis_tkeep,
    input  logic                       s_axis_tlast,
    input  logic [HOST_TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,

    // Hub to host
    output logic [       WORD_BITS-1:0] m_axis_tdata,
    output logic [                 7:0] m_axis_tkeep,
    output logic                        m_axis_tlast,
    output logic [HOST_TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,

    // Ingress crossing
    output logic   port_xing_in_valid,
    output xword_t port_xing_in_word,
    input  logic   xing_port_in_ready,
    output logic   port_core_taken,

    // Egress crossing
    input  logic   xing_port_eg_valid,
    input  xword_t xing_port_eg_word,
    output logic   port_xing_eg_ready,

    // Port events to the core
    output logic      port_xing_evt_valid,
    output port_evt_t port_xing_evt,
    input  logic      xing_port_evt_ready,

    // Core events to the port
    input  logic      xing_port_evt_valid,
    input  port_evt_t xing_port_evt,
    output logic      port_xing_evt_ready,

    // Time, status and configuration
    input tod_t      xing_port_time,
    input ctime_t    xing_port_ctime,
    input logic      xing_port_core_up,
    input port_cfg_t xing_port_cfg
);

  logic in_frame_cut;

  ptl_host_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .keep_rst_n        (keep_rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .port_xing_in_valid(port_xing_in_valid),
      .port_xing_in_word (port_xing_in_word),
      .xing_port_in_ready(xing_port_in_ready),
      .port_ctime        (xing_port_ctime),
      .core_up           (xing_port_core_up),
      .frame_cut         (in_frame_cut),
      .frames_taken      (port_core_taken)
  );

  ptl_host_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .xing_port_eg_valid (xing_port_eg_valid),
      .xing_port_eg_word  (xing_port_eg_word),
      .port_xing_eg_ready (port_xing_eg_ready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .port_time          (xing_port_time),
      .port_ctime         (xing_port_ctime),
      .core_up            (xing_port_core_up),
      .in_frame_cut       (in_frame_cut),
      .port_xing_evt_valid(port_xing_evt_valid),
      .port_xing_evt      (port_xing_evt),
      .xing_port_evt_ready(xing_port_evt_ready)
  );

  // Core events carry nothing for the host port
  assign port_xing_evt_ready = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  // Kept for a uniform port interface
  logic unused_inputs;
  assign unused_inputs = ^{xing_port_evt_valid, xing_port_evt, xing_port_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
