// Error status, first-error capture and the interrupt line. Every error
// event sets the sticky bit of its kind, the first event after the capture
// was re-armed fills the capture registers, and irq is the OR of the enabled
// status bits, passed to the APB clock through a synchronizer.
module ptl_irq
  import ptl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  reg_req_t                   reg_req,
    output reg_rsp_t                   reg_rsp,
    input  logic     [NUM_SOURCES-1:0] err_valid,
    input  err_evt_t [NUM_SOURCES-1:0] err_evt,
    input  logic                       apb_clk,
    input  logic                       apb_rst_n,
    output logic                       irq
);

  localparam logic [REG_ADDR_W-1:0] ERR_STATUS = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] ERR_ENABLE = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] ERR_FIRST = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] ERR_FIRST_INDEX = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] ERR_SET = 16'h0050;

  // Kind 0 is no error and has no status bit
  localparam logic [NUM_ERR_KINDS-1:0] KIND_MASK = {{(NUM_ERR_KINDS - 1) {1'b1}}, 1'b0};

  logic     [NUM_ERR_KINDS-1:0] status;
  logic     [NUM_ERR_KINDS-1:0] enable;
  logic     [NUM_ERR_KINDS-1:0] event_bits;
  logic     [NUM_ERR_KINDS-1:0] clear_bits;
  logic     [NUM_ERR_KINDS-1:0] set_bits;
  logic                         first_valid;
  err_evt_t                     first_evt;
  logic                         any_event;
  err_evt_t                     lowest_evt;
  logic                         first_clear;
  logic                         reg_write;
  logic                         reg_read;
  logic     [   REG_DATA_W-1:0] read_data;
  logic                         known_address;

  // Events of this cycle, lowest source first for the capture
  always_comb begin
    event_bits = '0;
    any_event  = 1'b0;
    lowest_evt = '0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      for (int unsigned k = 1; k < NUM_ERR_KINDS; k++) begin
        if (err_valid[s] && err_evt[s].kind == err_kind_e'(k)) begin
          event_bits[k] = 1'b1;
          any_event     = 1'b1;
          lowest_evt    = err_evt[s];
        end
      end
    end
  end

  assign reg_write = reg_req.valid && reg_req.write;
  assign reg_read = reg_req.valid && !reg_req.write;
  assign clear_bits = (reg_write && reg_req.addr == ERR_STATUS) ? reg_wbits(
      reg_req
  ) [NUM_ERR_KINDS-1:0] & KIND_MASK : '0;
  assign set_bits = (reg_write && reg_req.addr == ERR_SET) ? reg_wbits(
      reg_req
  ) [NUM_ERR_KINDS-1:0] & KIND_MASK : '0;
  assign first_clear = reg_write && reg_req.addr == ERR_FIRST && reg_wbits(reg_req) [31];

  // An event meeting a clear of its bit leaves the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status <= (status & ~clear_bits) | event_bits | set_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= '0;
    end else if (reg_write && reg_req.addr == ERR_ENABLE) begin
      enable <= reg_merge(32'(enable), reg_req) [NUM_ERR_KINDS-1:0] & KIND_MASK;
    end
  end

  // First-error capture, re-armed by clearing valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      first_evt   <= '0;
    end else if ((!first_valid || first_clear) && any_event) begin
      first_valid <= 1'b1;
      first_evt   <= lowest_evt;
    end else if (first_clear) begin
      first_valid <= 1'b0;
    end
  end

  // Register reads
  always_comb begin
    known_address = 1'b1;
    read_data     = '0;
    case (reg_req.addr)
      ERR_STATUS: read_data[NUM_ERR_KINDS-1:0] = status;
      ERR_ENABLE: read_data[NUM_ERR_KINDS-1:0] = enable;
      ERR_FIRST: begin
        read_data[31]   = first_valid;
        read_data[11:8] = first_evt.port;
        read_data[4:0]  = first_evt.kind;
      end
      ERR_FIRST_INDEX: read_data[15:0] = first_evt.index;
      ERR_SET: read_data = '0;
      default: known_address = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ack   <= reg_req.valid;
      reg_rsp.err   <= reg_req.valid && !known_address;
      reg_rsp.rdata <= reg_read ? read_data : '0;
    end
  end

  // Interrupt line
  logic irq_core;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_core <= 1'b0;
    end else begin
      irq_core <= |(status & enable);
    end
  end

  ptl_sync irq_sync (
      .clk  (apb_clk),
      .rst_n(apb_rst_n),
      .d    (irq_core),
      .q    (irq)
  );

endmodule
