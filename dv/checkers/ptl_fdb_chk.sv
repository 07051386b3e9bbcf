// Lookup pipeline, RAM port sharing and register answer checks for ptl_fdb
module ptl_fdb_chk
  import ptl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        parser_fdb_valid,
    input logic        fdb_parser_ready,
    input logic        fdb_ingress_lookup_valid,
    input lookup_rsp_t fdb_ingress_lookup,
    input logic        fdb_admit_learn_ready,
    input reg_req_t    reg_req,
    input reg_rsp_t    reg_rsp,
    input logic        fdb_init_done,

    // Inside the unit
    input logic     lookup_fire,
    input logic     fdb_ram_en,
    input logic     fdb_ram_we,
    input logic     engine_en,
    input logic     engine_we,
    input logic     lk2_valid,
    input port_t    lk2_port,
    input fdb_rsp_t lk_rsp
);

  localparam logic [REG_ADDR_W-1:0] WINDOW_LOW = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] WINDOW_HIGH = 16'h1080;
  localparam int unsigned LOOKUP_LATENCY = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_learn_ready :
  assert property (fdb_admit_learn_ready);
  a_no_lookup_before_init :
  assert property (!fdb_init_done |-> !fdb_parser_ready);

  // Every lookup is answered a fixed number of cycles later, one per cycle
  a_lookup_answered :
  assert property (parser_fdb_valid && fdb_parser_ready |-> ##LOOKUP_LATENCY
                   fdb_ingress_lookup_valid);
  a_lookup_asked :
  assert property (fdb_ingress_lookup_valid |-> $past(
      parser_fdb_valid && fdb_parser_ready, LOOKUP_LATENCY
  ));

  // Lookups own the RAM port, and the engine only moves when it gets it
  a_lookup_reads :
  assert property (lookup_fire |-> fdb_ram_en && !fdb_ram_we);
  a_engine_write :
  assert property (engine_en && engine_we && !lookup_fire |-> fdb_ram_we);

  // Results never point back at the ingress port
  a_not_back :
  assert property (lk2_valid |-> !lk_rsp.dest_mask[lk2_port]);
  a_hit_or_flood :
  assert property (fdb_ingress_lookup_valid |->
                   (fdb_ingress_lookup.fdb.hit != fdb_ingress_lookup.fdb.flood));
  a_stream_on_hit :
  assert property (fdb_ingress_lookup_valid && fdb_ingress_lookup.fdb.stream_valid |->
                   fdb_ingress_lookup.fdb.hit);

  // Every window access is answered in the next cycle
  a_reg_answer :
  assert property (reg_req.valid && (reg_req.addr >= WINDOW_LOW) && (reg_req.addr < WINDOW_HIGH)
                   |=> reg_rsp.ack);
  a_reg_quiet :
  assert property (reg_rsp.ack |-> $past(reg_req.valid));

endmodule

bind ptl_fdb ptl_fdb_chk u_fdb_chk (.*);
