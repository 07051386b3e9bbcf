// Assertions for ptl_xgmac, bound into every instance
module ptl_xgmac_chk
  import ptl_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic      [WORD_BITS-1:0] xgmii_txd,
    input logic      [          7:0] xgmii_txc,
    input logic                      port_xing_in_valid,
    input xword_t                    port_xing_in_word,
    input logic                      xing_port_in_ready,
    input logic                      xing_port_eg_valid,
    input logic                      port_xing_eg_ready,
    input logic                      port_xing_evt_valid,
    input port_evt_t                 port_xing_evt,
    input logic                      xing_port_evt_ready,
    input logic                      xing_port_core_up
);

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] XGMII_SEQUENCE = 8'h9C;

  // Ingress words hold until taken, unless the core went down
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_xing_in_valid && !xing_port_in_ready && xing_port_core_up |=>
      !xing_port_core_up || (port_xing_in_valid && $stable(
      port_xing_in_word
  )));

  a_in_core_down :
  assert property (@(posedge clk) disable iff (!rst_n) !xing_port_core_up |=> !port_xing_in_valid);

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_xing_evt_valid && !xing_port_evt_ready && xing_port_core_up |=>
      !xing_port_core_up || (port_xing_evt_valid && $stable(
      port_xing_evt
  )));

  // Ingress frame order: metadata word, data words, one eof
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

  a_in_meta_not_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_xing_in_valid && port_xing_in_word.sof |-> !port_xing_in_word.eof);

  // Transmit line: control codes, start lanes and unbroken frames
  logic [7:0] lane_start;
  logic [7:0] lane_term;
  logic [7:0] lane_known;
  logic [7:0] lane_idle;
  logic       tx_in_frame;
  logic       tx_in_frame_next;
  logic       idle_in_frame;

  always_comb begin
    tx_in_frame_next = tx_in_frame;
    idle_in_frame    = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      lane_start[lane] = xgmii_txc[lane] && (xgmii_txd[8*lane+:8] == XGMII_START);
      lane_term[lane] = xgmii_txc[lane] && (xgmii_txd[8*lane+:8] == XGMII_TERM);
      lane_idle[lane] = xgmii_txc[lane] && (xgmii_txd[8*lane+:8] == XGMII_IDLE);
      lane_known[lane] = !xgmii_txc[lane] ||
                         (xgmii_txd[8*lane+:8] inside {XGMII_IDLE, XGMII_START, XGMII_TERM,
                                                      XGMII_ERROR, XGMII_SEQUENCE});
      if (lane_start[lane]) begin
        tx_in_frame_next = 1'b1;
      end else if (lane_term[lane]) begin
        tx_in_frame_next = 1'b0;
      end else if (lane_idle[lane] && tx_in_frame_next) begin
        idle_in_frame = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_in_frame <= 1'b0;
    end else begin
      tx_in_frame <= tx_in_frame_next;
    end
  end

  a_tx_known_codes :
  assert property (@(posedge clk) disable iff (!rst_n) &lane_known);

  a_tx_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_start & 8'b1110_1110) == '0);

  a_tx_no_idle_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_in_frame);

  a_tx_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_start != '0) |-> !tx_in_frame);

endmodule

bind ptl_xgmac ptl_xgmac_chk u_ptl_xgmac_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .xgmii_txd          (xgmii_txd),
    .xgmii_txc          (xgmii_txc),
    .port_xing_in_valid (port_xing_in_valid),
    .port_xing_in_word  (port_xing_in_word),
    .xing_port_in_ready (xing_port_in_ready),
    .xing_port_eg_valid (xing_port_eg_valid),
    .port_xing_eg_ready (port_xing_eg_ready),
    .port_xing_evt_valid(port_xing_evt_valid),
    .port_xing_evt      (port_xing_evt),
    .xing_port_evt_ready(xing_port_evt_ready),
    .xing_port_core_up  (xing_port_core_up)
);
