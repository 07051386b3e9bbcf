// XGMII link fault detection from received sequence ordered sets
module ptl_xgmac_fault
  import ptl_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [WORD_BITS-1:0] xgmii_rxd,
    input  logic [          7:0] xgmii_rxc,
    output logic [          1:0] link_fault
);

  localparam logic [7:0] XGMII_SEQUENCE = 8'h9C;
  localparam logic [23:0] LOCAL_FAULT_CODE = 24'h01_0000;
  localparam logic [23:0] REMOTE_FAULT_CODE = 24'h02_0000;
  // 128 columns, two per word
  localparam logic [6:0] CLEAR_WORDS = 7'd64;
  localparam logic [2:0] SET_COUNT = 3'd4;

  logic [WORD_BITS-1:0] rxd_s1;
  logic [          7:0] rxc_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_s1 <= '0;
      rxc_s1 <= '1;
    end else begin
      rxd_s1 <= xgmii_rxd;
      rxc_s1 <= xgmii_rxc;
    end
  end

  // Ordered sets in lane 0 and lane 4
  logic [1:0] column_local;
  logic [1:0] column_remote;

  always_comb begin
    for (int column = 0; column < 2; column++) begin
      column_local[column] = (rxc_s1[4*column+:4] == 4'b0001) &&
                             (rxd_s1[32*column+:8] == XGMII_SEQUENCE) &&
                             (rxd_s1[32*column+8+:24] == LOCAL_FAULT_CODE);
      column_remote[column] = (rxc_s1[4*column+:4] == 4'b0001) &&
                              (rxd_s1[32*column+:8] == XGMII_SEQUENCE) &&
                              (rxd_s1[32*column+8+:24] == REMOTE_FAULT_CODE);
    end
  end

  logic       seen_local;
  logic       seen_remote;
  logic [1:0] seen_kind;
  logic [2:0] seen_count;
  logic [1:0] last_kind;
  logic [2:0] sequence_count;
  logic [2:0] sequence_count_next;
  logic [6:0] idle_words;

  assign seen_local = |column_local;
  assign seen_remote = |column_remote;
  assign seen_kind = seen_local ? FAULT_LOCAL : FAULT_REMOTE;
  assign seen_count  = seen_local ? 3'(column_local[0] + column_local[1])
                                  : 3'(column_remote[0] + column_remote[1]);

  always_comb begin
    if ((seen_kind == last_kind) && (idle_words < CLEAR_WORDS)) begin
      sequence_count_next = sequence_count + seen_count;
    end else begin
      sequence_count_next = seen_count;
    end
    if (sequence_count_next > SET_COUNT) begin
      sequence_count_next = SET_COUNT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_kind      <= FAULT_NONE;
      sequence_count <= '0;
      idle_words     <= CLEAR_WORDS;
      link_fault     <= FAULT_NONE;
    end else if (seen_local || seen_remote) begin
      last_kind      <= seen_kind;
      sequence_count <= sequence_count_next;
      idle_words     <= '0;
      if (sequence_count_next == SET_COUNT) begin
        link_fault <= seen_kind;
      end
    end else if (idle_words < CLEAR_WORDS) begin
      idle_words <= idle_words + 7'd1;
      if (idle_words == CLEAR_WORDS - 7'd1) begin
        link_fault     <= FAULT_NONE;
        sequence_count <= '0;
      end
    end
  end

endmodule
