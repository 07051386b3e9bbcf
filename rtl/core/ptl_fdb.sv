// Forwarding database: hashed four-way MAC and VID table, VLAN member sets.
//
// A lookup reads the four ways of one set as a single wide word together with
// the VLAN entry, registers them, and compares and merges in the next cycle, so
// lookups run at one per cycle. Lookups own the RAM port; a maintenance engine
// (init sweep, register commands, learning and the aging sweep) runs one
// read-modify-write at a time in the cycles they leave. Only one modification
// is ever in flight, so it never races another update of the same set.
module ptl_fdb
  import ptl_pkg::*;
  import ptl_fdb_pkg::*;
#(
    parameter logic [REG_ADDR_W-1:0] FDB_BASE = 16'h1000,
    parameter logic [REG_ADDR_W-1:0] VLAN_BASE = 16'h1040,
    parameter int unsigned SETS = FDB_SETS,
    parameter int unsigned VLANS = NUM_VLANS,
    parameter int unsigned TICK_CYCLES = 3_200_000,
    parameter int unsigned LEARN_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic   parser_fdb_valid,
    input  ctx_t   parser_fdb_ctx,
    input  port_t  parser_fdb_port,
    input  parse_t parser_fdb_parse,
    output logic   fdb_parser_ready,

    output logic        fdb_ingress_lookup_valid,
    output lookup_rsp_t fdb_ingress_lookup,

    input  logic   admit_fdb_learn_valid,
    input  learn_t admit_fdb_learn,
    output logic   fdb_admit_learn_ready,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // Aging period in units of 10 ms, 0 stops aging
    input logic [15:0] cfg_age_period,

    output logic fdb_init_done,
    output logic fdb_learn_drop_queue,
    output logic fdb_learn_drop_set,
    output logic fdb_parity_error
);

  localparam int unsigned SET_W = $unsigned($clog2(SETS));
  localparam int unsigned VLAN_W = $unsigned($clog2(VLANS));
  localparam int unsigned WAY_W = $unsigned($clog2(FDB_WAYS));
  localparam logic [VLAN_W-1:0] VLAN_LAST = VLAN_W'(VLANS - 1);

  // RAM ports
  logic fdb_ram_en;
  logic fdb_ram_we;
  logic [SET_W-1:0] fdb_ram_addr;
  fdb_set_t fdb_ram_wdata;
  fdb_set_t fdb_ram_rdata;
  logic [$bits(fdb_set_t)-1:0] fdb_ram_rdata_bits;
  logic vlan_ram_en;
  logic vlan_ram_we;
  logic [VLAN_W-1:0] vlan_ram_addr;
  vlan_entry_t vlan_ram_wdata;
  vlan_entry_t vlan_ram_rdata;

  ptl_ram_1rw #(
      .DEPTH(SETS),
      .WIDTH($bits(fdb_set_t))
  ) u_fdb_ram (
      .clk  (clk),
      .en   (fdb_ram_en),
      .we   (fdb_ram_we),
      .addr (fdb_ram_addr),
      .wdata($bits(fdb_set_t)'(fdb_ram_wdata)),
      .rdata(fdb_ram_rdata_bits)
  );

  ptl_ram_1rw #(
      .DEPTH(VLANS),
      .WIDTH($bits(vlan_entry_t))
  ) u_vlan_ram (
      .clk  (clk),
      .en   (vlan_ram_en),
      .we   (vlan_ram_we),
      .addr (vlan_ram_addr),
      .wdata(vlan_ram_wdata),
      .rdata(vlan_ram_rdata)
  );

  assign fdb_ram_rdata = fdb_set_t'(fdb_ram_rdata_bits);

  // Lookup stage 0: hash and read
  logic lookup_fire;
  logic [SET_W-1:0] lookup_set;
  logic fdb_init_q;
  logic vlan_init_q;

  assign fdb_init_done = fdb_init_q && vlan_init_q;
  assign fdb_parser_ready = fdb_init_done;
  assign lookup_fire = parser_fdb_valid && fdb_parser_ready;

  ptl_fdb_hash #(
      .SET_W(SET_W)
  ) u_lookup_hash (
      .mac(parser_fdb_parse.da),
      .vid(parser_fdb_parse.vid),
      .set(lookup_set)
  );

  // Lookup stage 1: RAM output
  logic   lk1_valid;
  ctx_t   lk1_ctx;
  port_t  lk1_port;
  parse_t lk1_parse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk1_valid <= 1'b0;
    end else begin
      lk1_valid <= lookup_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_fire) begin
      lk1_ctx   <= parser_fdb_ctx;
      lk1_port  <= parser_fdb_port;
      lk1_parse <= parser_fdb_parse;
    end
  end

  // Lookup stage 2: registered set and VLAN entry
  logic lk2_valid;
  ctx_t lk2_ctx;
  port_t lk2_port;
  parse_t lk2_parse;
  fdb_set_t lk2_set;
  vlan_entry_t lk2_vlan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk2_valid <= 1'b0;
    end else begin
      lk2_valid <= lk1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lk1_valid) begin
      lk2_ctx   <= lk1_ctx;
      lk2_port  <= lk1_port;
      lk2_parse <= lk1_parse;
      lk2_set   <= fdb_ram_rdata;
      lk2_vlan  <= vlan_ram_rdata;
    end
  end

  // Lookup stage 3: compare ways and merge with the VLAN set
  logic [FDB_WAYS-1:0] lk_way_hit;
  logic [FDB_WAYS-1:0] lk_way_bad;
  logic lk_vlan_bad;
  port_mask_t lk_members;
  // Only the mask and stream of the hit way are forwarded
  /* verilator lint_off UNUSEDSIGNAL */
  fdb_entry_t lk_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lk_hit;
  fdb_rsp_t lk_rsp;

  always_comb begin
    lk_entry = '0;
    for (int unsigned w = 0; w < FDB_WAYS; w++) begin
      lk_way_bad[w] = ^lk2_set[w];
      lk_way_hit[w] = !lk_way_bad[w] && lk2_set[w].valid && (lk2_set[w].mac == lk2_parse.da) &&
          (lk2_set[w].vid == lk2_parse.vid);
      if (lk_way_hit[w]) begin
        lk_entry = lk2_set[w];
      end
    end
    lk_hit = |lk_way_hit;
    lk_vlan_bad = ^lk2_vlan;
    lk_members = lk_vlan_bad ? '1 : lk2_vlan.members;

    lk_rsp.hit = lk_hit;
    lk_rsp.flood = !lk_hit;
    lk_rsp.dest_mask = (lk_hit ? lk_entry.mask : '1) & lk_members & ~(port_mask_t'(1) << lk2_port);
    lk_rsp.stream_valid = lk_hit && lk_entry.stream_valid;
    lk_rsp.stream = lk_entry.stream;
    lk_rsp.vlan_member = |(lk_members & (port_mask_t'(1) << lk2_port));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_ingress_lookup_valid <= 1'b0;
    end else begin
      fdb_ingress_lookup_valid <= lk2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lk2_valid) begin
      fdb_ingress_lookup.ctx   <= lk2_ctx;
      fdb_ingress_lookup.parse <= lk2_parse;
      fdb_ingress_lookup.fdb   <= lk_rsp;
    end
  end

  // Maintenance engine and table windows
  logic engine_en;
  logic engine_we;
  logic [SET_W-1:0] engine_addr;
  fdb_set_t engine_wdata;
  logic cmd_pending;
  fdb_cmd_e cmd_op;
  logic [SET_W-1:0] cmd_set;
  logic [WAY_W-1:0] cmd_way;
  fdb_entry_t cmd_data;
  logic cmd_start;
  logic cmd_result;
  logic cmd_error;
  logic cmd_ecc;
  logic [WAY_W-1:0] cmd_result_way;
  fdb_entry_t cmd_entry;
  logic cmd_done;
  logic engine_parity_error;
  logic window_vlan_en;
  logic window_vlan_we;
  logic [VLAN_W-1:0] window_vlan_addr;
  vlan_entry_t window_vlan_wdata;

  assign fdb_admit_learn_ready = 1'b1;
  assign fdb_parity_error = engine_parity_error ||
      (lk2_valid && (lk_vlan_bad || (lk_way_bad != '0)));

  ptl_fdb_engine #(
      .SETS       (SETS),
      .TICK_CYCLES(TICK_CYCLES),
      .LEARN_DEPTH(LEARN_DEPTH)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_free       (!lookup_fire),
      .ram_en          (engine_en),
      .ram_we          (engine_we),
      .ram_addr        (engine_addr),
      .ram_wdata       (engine_wdata),
      .ram_rdata       (fdb_ram_rdata),
      .init_done       (fdb_init_q),
      .learn_valid     (admit_fdb_learn_valid),
      .learn           (admit_fdb_learn),
      .learn_drop_queue(fdb_learn_drop_queue),
      .learn_drop_set  (fdb_learn_drop_set),
      .age_period      (cfg_age_period),
      .cmd_pending     (cmd_pending),
      .cmd_op          (cmd_op),
      .cmd_set         (cmd_set),
      .cmd_way         (cmd_way),
      .cmd_data        (cmd_data),
      .cmd_start       (cmd_start),
      .cmd_result      (cmd_result),
      .cmd_error       (cmd_error),
      .cmd_ecc         (cmd_ecc),
      .cmd_result_way  (cmd_result_way),
      .cmd_entry       (cmd_entry),
      .cmd_done        (cmd_done),
      .parity_error    (engine_parity_error)
  );

  ptl_fdb_window #(
      .FDB_BASE (FDB_BASE),
      .VLAN_BASE(VLAN_BASE),
      .SETS     (SETS),
      .VLANS    (VLANS)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req       (reg_req),
      .reg_rsp       (reg_rsp),
      .cmd_pending   (cmd_pending),
      .cmd_op        (cmd_op),
      .cmd_set       (cmd_set),
      .cmd_way       (cmd_way),
      .cmd_data      (cmd_data),
      .cmd_start     (cmd_start),
      .cmd_result    (cmd_result),
      .cmd_error     (cmd_error),
      .cmd_ecc       (cmd_ecc),
      .cmd_result_way(cmd_result_way),
      .cmd_entry     (cmd_entry),
      .cmd_done      (cmd_done),
      .vlan_port_free(vlan_init_q && !lookup_fire),
      .vlan_en       (window_vlan_en),
      .vlan_we       (window_vlan_we),
      .vlan_addr     (window_vlan_addr),
      .vlan_wdata    (window_vlan_wdata),
      .vlan_rdata    (vlan_ram_rdata)
  );

  // FDB RAM port: the engine only runs its init sweep before lookups are
  // accepted, and otherwise takes the cycles without a lookup
  always_comb begin
    fdb_ram_en = engine_en;
    fdb_ram_we = engine_we;
    fdb_ram_addr = engine_addr;
    fdb_ram_wdata = engine_wdata;
    if (lookup_fire) begin
      fdb_ram_en   = 1'b1;
      fdb_ram_we   = 1'b0;
      fdb_ram_addr = lookup_set;
    end
  end

  // VLAN RAM port
  logic [VLAN_W-1:0] vlan_init_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_init_idx <= '0;
      vlan_init_q   <= 1'b0;
    end else if (!vlan_init_q) begin
      vlan_init_idx <= vlan_init_idx + 1'b1;
      if (vlan_init_idx == VLAN_LAST) begin
        vlan_init_q <= 1'b1;
      end
    end
  end

  always_comb begin
    vlan_ram_en = 1'b0;
    vlan_ram_we = 1'b0;
    vlan_ram_addr = window_vlan_addr;
    vlan_ram_wdata = window_vlan_wdata;
    if (!vlan_init_q) begin
      vlan_ram_en = 1'b1;
      vlan_ram_we = 1'b1;
      vlan_ram_addr = vlan_init_idx;
      vlan_ram_wdata = seal_vlan('1);
    end else if (lookup_fire) begin
      vlan_ram_en   = 1'b1;
      vlan_ram_addr = parser_fdb_parse.vid[VLAN_W-1:0];
    end else if (window_vlan_en) begin
      vlan_ram_en = 1'b1;
      vlan_ram_we = window_vlan_we;
    end
  end

endmodule
