// Error status, first-error capture and interrupt against a cycle model
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int NUM_SOURCES = 4;
  localparam int CYCLES = 20000;
  localparam logic [NUM_ERR_KINDS-1:0] KIND_BITS = ~(NUM_ERR_KINDS)'(1);
  localparam logic [15:0] ERR_STATUS = 16'h0040;
  localparam logic [15:0] ERR_ENABLE = 16'h0044;
  localparam logic [15:0] ERR_FIRST = 16'h0048;
  localparam logic [15:0] ERR_FIRST_INDEX = 16'h004C;
  localparam logic [15:0] ERR_SET = 16'h0050;
  localparam logic [15:0] ADDRESSES[6] = '{
      ERR_STATUS,
      ERR_ENABLE,
      ERR_FIRST,
      ERR_FIRST_INDEX,
      ERR_SET,
      16'h0054
  };

  logic                       clk;
  logic                       rst_n;
  logic                       apb_clk;
  logic                       apb_rst_n;
  reg_req_t                   reg_req;
  reg_rsp_t                   reg_rsp;
  logic     [NUM_SOURCES-1:0] err_valid;
  err_evt_t [NUM_SOURCES-1:0] err_evt;
  logic                       irq;

  ptl_irq #(
      .NUM_SOURCES(NUM_SOURCES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req  (reg_req),
      .reg_rsp  (reg_rsp),
      .err_valid(err_valid),
      .err_evt  (err_evt),
      .apb_clk  (apb_clk),
      .apb_rst_n(apb_rst_n),
      .irq      (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  initial begin
    apb_clk = 1'b0;
    #0.7ns;
    forever #5ns apb_clk = ~apb_clk;
  end

  // Model, updated on every core edge with what the design sees
  logic     [NUM_ERR_KINDS-1:0] status;
  logic     [NUM_ERR_KINDS-1:0] enable;
  logic                         first_valid;
  err_evt_t                     first;
  logic                         expect_pending;
  logic     [             31:0] expect_rdata;
  logic                         expect_err;
  int                           errors;
  int                           reads_checked;
  int                           irq_high_cycles;
  int                           stable_cycles;
  logic                         model_irq;

  always @(posedge clk) begin
    logic     [NUM_ERR_KINDS-1:0] events;
    logic                         any;
    err_evt_t                     lowest;
    if (!rst_n) begin
      status = '0;
      enable = '0;
      first_valid = 1'b0;
      first = '0;
      expect_pending = 1'b0;
    end else begin
      // Response to the access of the previous cycle
      if (expect_pending) begin
        if (!reg_rsp.ack || reg_rsp.err !== expect_err ||
            (!expect_err && reg_rsp.rdata !== expect_rdata)) begin
          errors++;
          if (errors < 10)
            $error(
                "response ack %b err %b rdata %h, expected err %b rdata %h",
                reg_rsp.ack,
                reg_rsp.err,
                reg_rsp.rdata,
                expect_err,
                expect_rdata
            );
        end
        reads_checked++;
      end
      expect_pending = 1'b0;

      events = '0;
      any = 1'b0;
      lowest = '0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (err_valid[s] && err_evt[s].kind != ERR_NONE && int'(err_evt[s].kind) < NUM_ERR_KINDS) begin
          events[err_evt[s].kind] = 1'b1;
          if (!any) lowest = err_evt[s];
          any = 1'b1;
        end
      end

      if (reg_req.valid) begin
        expect_pending = 1'b1;
        expect_err = 1'b0;
        expect_rdata = '0;
        if (!reg_req.write) begin
          case (reg_req.addr)
            ERR_STATUS: expect_rdata = 32'(status);
            ERR_ENABLE: expect_rdata = 32'(enable);
            ERR_FIRST: expect_rdata = {first_valid, 19'b0, first.port, 3'b0, first.kind};
            ERR_FIRST_INDEX: expect_rdata = 32'(first.index);
            ERR_SET: expect_rdata = '0;
            default: expect_err = 1'b1;
          endcase
        end else if (!(reg_req.addr inside {ERR_STATUS, ERR_ENABLE, ERR_FIRST, ERR_FIRST_INDEX,
                                             ERR_SET})) begin
          expect_err = 1'b1;
        end
      end

      // Capture and sticky bits; an event beats a clear of its own bit
      if (any && (!first_valid || (reg_req.valid && reg_req.write && reg_req.addr == ERR_FIRST
                                   && reg_req.wdata[31]))) begin
        first_valid = 1'b1;
        first = lowest;
      end else if (reg_req.valid && reg_req.write && reg_req.addr == ERR_FIRST &&
                   reg_req.wdata[31]) begin
        first_valid = 1'b0;
      end
      if (reg_req.valid && reg_req.write && reg_req.addr == ERR_STATUS)
        status = status & ~(reg_req.wdata[NUM_ERR_KINDS-1:0] & KIND_BITS);
      if (reg_req.valid && reg_req.write && reg_req.addr == ERR_SET)
        status = status | (reg_req.wdata[NUM_ERR_KINDS-1:0] & KIND_BITS);
      if (reg_req.valid && reg_req.write && reg_req.addr == ERR_ENABLE)
        enable = reg_req.wdata[NUM_ERR_KINDS-1:0] & KIND_BITS;
      status = status | events;
    end
  end

  // The interrupt follows the model once it has been steady for two core
  // cycles and three APB cycles
  localparam int STEADY_CORE_CYCLES = 12;

  always @(posedge clk) begin
    if (model_irq == |(status & enable)) stable_cycles++;
    else stable_cycles = 0;
    model_irq = |(status & enable);
  end

  always @(posedge apb_clk) begin
    if (rst_n && apb_rst_n) begin
      if (stable_cycles > STEADY_CORE_CYCLES && irq !== model_irq) begin
        errors++;
        if (errors < 10) $error("irq %b, expected %b", irq, model_irq);
      end
      if (irq) irq_high_cycles++;
    end
  end

  initial begin
    errors = 0;
    reads_checked = 0;
    irq_high_cycles = 0;
    stable_cycles = 0;
    model_irq = 1'b0;
    rst_n = 1'b0;
    apb_rst_n = 1'b0;
    reg_req = '0;
    err_valid = '0;
    err_evt = '0;
    #10ns;
    @(negedge clk) rst_n = 1'b1;
    apb_rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int s = 0; s < NUM_SOURCES; s++) begin
        err_valid[s] = ($urandom_range(99) < ((cycle / 2000) % 2 == 0 ? 2 : 20));
        err_evt[s] = '{
            kind: err_kind_e'($urandom_range(15)),
            port: port_t'($urandom()),
            index: 16'($urandom())
        };
      end
      // Accesses every other cycle at most, as the register block issues them
      if (!reg_req.valid && !reg_rsp.ack && $urandom_range(2) == 0) begin
        reg_req.valid = 1'b1;
        reg_req.write = $urandom_range(1);
        reg_req.addr = ADDRESSES[$urandom_range(5)];
        reg_req.wstrb = 4'hF;
        reg_req.wdata = (reg_req.addr == ERR_FIRST) ? {$urandom_range(1) == 1, 31'($urandom())} :
            $urandom();
        if (reg_req.addr == ERR_SET) reg_req.wdata &= 32'($urandom());
      end else begin
        reg_req = '0;
      end

      // Reset alone in mid-run, with an access in the first cycle after it
      if (cycle == CYCLES / 2) begin
        #0.3ns rst_n = 1'b0;
        @(negedge clk);
        rst_n   = 1'b1;
        reg_req = '{valid: 1'b1, write: 1'b0, addr: ERR_STATUS, wdata: '0, wstrb: 4'hF};
      end
    end
    @(negedge clk);
    reg_req   = '0;
    err_valid = '0;
    repeat (20) @(negedge clk);

    if (reads_checked < 2000 || irq_high_cycles == 0) begin
      errors++;
      $error("only %0d accesses checked, irq high %0d cycles", reads_checked, irq_high_cycles);
    end
    if (errors == 0) begin
      $display("PASS tb_ptl_irq");
    end
    $finish;
  end

endmodule
