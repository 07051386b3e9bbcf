// APB4 master for the hub register block
`timescale 1ns / 1ps

module ptl_tb_apb_master
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [REG_ADDR_W-1:0] paddr,
    output logic [          31:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [          31:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  int unsigned                  timeout_cycles = 20000;
  bit                           last_error;
  semaphore                     lock;

  // Bus values set by the tasks
  logic                         drive_psel;
  logic                         drive_penable;
  logic                         drive_pwrite;
  logic        [REG_ADDR_W-1:0] drive_paddr;
  logic        [          31:0] drive_pwdata;
  logic        [           3:0] drive_pstrb;
  logic        [           2:0] drive_pprot;

  initial begin
    drive_psel = 1'b0;
    drive_penable = 1'b0;
    drive_pwrite = 1'b0;
    drive_paddr = '0;
    drive_pwdata = '0;
    drive_pstrb = '0;
    drive_pprot = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    lock = new(1);
  end

  // The tasks write the bus through this one block, whose nonblocking
  // assignments land in the same time step as they would from the task.
  // Tests inline the tasks thousands of times, and Verilator keeps a pending
  // flag for every nonblocking assignment it inlines and checks them all in
  // every time step, which took most of a test's run time.
  always @(drive_psel, drive_penable, drive_pwrite, drive_paddr, drive_pwdata, drive_pstrb,
           drive_pprot) begin
    psel <= drive_psel;
    penable <= drive_penable;
    pwrite <= drive_pwrite;
    paddr <= drive_paddr;
    pwdata <= drive_pwdata;
    pstrb <= drive_pstrb;
    pprot <= drive_pprot;
  end

  task automatic access (input bit write, input logic [REG_ADDR_W-1:0] addr,
                         input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    int unsigned waited;
    lock.get(1);
    @(posedge clk);
    drive_psel = 1'b1;
    drive_penable = 1'b0;
    drive_pwrite = write;
    drive_paddr = addr;
    drive_pwdata = write ? wdata : 32'h0;
    drive_pstrb = write ? 4'hF : 4'h0;
    drive_pprot = 3'b000;
    @(posedge clk);
    drive_penable = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        rdata = 0;
        error = 1;
        drive_psel = 1'b0;
        drive_penable = 1'b0;
        lock.put(1);
        return;
      end
      waited++;
      if (waited > timeout_cycles) $fatal(1, "apb: no pready for %0d cycles at %04x", waited, addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    error = pslverr;
    last_error = pslverr;
    @(posedge clk);
    drive_psel = 1'b0;
    drive_penable = 1'b0;
    lock.put(1);
  endtask

  task automatic write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    access (1, addr, data, unused, error);
    if (error) tb_error($sformatf("apb: write of %08x to %04x answered with pslverr", data, addr));
  endtask

  task automatic read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    access (0, addr, 32'h0, data, error);
    if (error) tb_error($sformatf("apb: read of %04x answered with pslverr", addr));
  endtask

  // Start an access on the first rising edge after reset ends
  task automatic access_after_reset(input bit write, input logic [REG_ADDR_W-1:0] addr,
                                    input logic [31:0] wdata, output logic [31:0] rdata,
                                    output bit error);
    lock.get(1);
    @(posedge rst_n);
    drive_psel = 1'b1;
    drive_penable = 1'b0;
    drive_pwrite = write;
    drive_paddr = addr;
    drive_pwdata = wdata;
    drive_pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    drive_penable = 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    drive_psel = 1'b0;
    drive_penable = 1'b0;
    lock.put(1);
  endtask

endmodule
