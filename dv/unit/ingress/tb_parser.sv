// Unit testbench of ptl_parser against a reference decode, with backpressure
module tb;
  import ptl_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  logic ingress_parser_hdr_valid;
  hdr_req_t ingress_parser_hdr;
  logic parser_ingress_hdr_ready;
  logic parser_fdb_valid;
  ctx_t parser_fdb_ctx;
  port_t parser_fdb_port;
  parse_t parser_fdb_parse;
  logic fdb_parser_ready;
  port_cfg_t [NUM_PORTS-1:0] cfg;

  ptl_parser dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_parser_hdr_valid(ingress_parser_hdr_valid),
      .ingress_parser_hdr      (ingress_parser_hdr),
      .parser_ingress_hdr_ready(parser_ingress_hdr_ready),
      .parser_fdb_valid        (parser_fdb_valid),
      .parser_fdb_ctx          (parser_fdb_ctx),
      .parser_fdb_port         (parser_fdb_port),
      .parser_fdb_parse        (parser_fdb_parse),
      .fdb_parser_ready        (fdb_parser_ready),
      .cfg                     (cfg)
  );

  typedef struct {
    ctx_t   ctx;
    port_t  port;
    parse_t parse;
  } expect_t;

  expect_t expect_q[$];
  int errors;
  int checked;
  int unsigned stall_pct;

  // Reference decode, byte by byte as the frame arrives on the wire
  function automatic parse_t model(input hdr_req_t req, input port_cfg_t port_cfg);
    parse_t p;
    byte unsigned b[32];
    int unsigned tpid;
    int unsigned tci;
    for (int i = 0; i < 32; i++) b[i] = req.header[8*i+:8];
    p = '0;
    for (int i = 0; i < 6; i++) begin
      p.da = (p.da << 8) | 48'(b[i]);
      p.sa = (p.sa << 8) | 48'(b[6+i]);
    end
    tpid = (b[12] << 8) | b[13];
    tci  = (b[14] << 8) | b[15];
    if (tpid == 'h8100) begin
      p.vlan_tagged = 1'b1;
      p.pcp = 3'(tci >> 13);
      p.vid = ((tci & 'hFFF) == 0) ? port_cfg.pvid : vid_t'(tci & 'hFFF);
      p.ethertype = 16'((b[16] << 8) | b[17]);
    end else begin
      p.pcp = 3'd0;
      p.vid = port_cfg.pvid;
      p.ethertype = 16'(tpid);
    end
    p.tclass = req.class_valid ? req.tclass : class_t'(port_cfg.pcp_to_class >> (3 * p.pcp));
    p.express = port_cfg.express_classes[p.tclass];
    p.da_multicast = b[0] & 1;
    p.da_broadcast = (p.da == 48'hFFFF_FFFF_FFFF);
    return p;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (parser_fdb_valid && fdb_parser_ready) begin
        expect_t want;
        if (expect_q.size() == 0) begin
          $error("output with nothing expected");
          errors++;
        end else begin
          want = expect_q.pop_front();
          checked++;
          if (parser_fdb_ctx != want.ctx || parser_fdb_port != want.port ||
              parser_fdb_parse != want.parse) begin
            $error("parse of ctx %0d differs: got %p want %p", want.ctx, parser_fdb_parse,
                   want.parse);
            errors++;
          end
        end
      end
      fdb_parser_ready <= $urandom_range(99) >= stall_pct;
    end
  end

  task automatic send(input hdr_req_t req);
    expect_t e;
    @(negedge clk);
    ingress_parser_hdr_valid = 1'b1;
    ingress_parser_hdr = req;
    e.ctx = req.ctx;
    e.port = req.port;
    e.parse = model(req, cfg[req.port]);
    expect_q.push_back(e);
    @(posedge clk);
    while (!parser_ingress_hdr_ready) @(posedge clk);
    @(negedge clk);
    ingress_parser_hdr_valid = 1'b0;
  endtask

  function automatic hdr_req_t random_req();
    hdr_req_t req;
    for (int i = 0; i < 8; i++) req.header[32*i+:32] = $urandom;
    req.ctx = ctx_t'($urandom_range(NUM_CTX - 1));
    req.port = port_t'($urandom_range(NUM_PORTS - 1));
    req.class_valid = $urandom_range(3) == 0;
    req.tclass = class_t'($urandom);
    case ($urandom_range(
        5
    ))
      0, 1: begin
        req.header[8*12+:16] = 16'h0081;
      end
      2: begin
        req.header[8*12+:16] = 16'h0081;
        req.header[8*14+:16] = {8'h00, 3'($urandom), 1'b0, 4'h0};
      end
      3: req.header[8*0+:48] = '1;
      default: begin
      end
    endcase
    return req;
  endfunction

  initial begin
    errors = 0;
    checked = 0;
    stall_pct = 0;
    ingress_parser_hdr_valid = 1'b0;
    ingress_parser_hdr = '0;
    fdb_parser_ready = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg[p] = '0;
      cfg[p].pvid = vid_t'($urandom_range(4095, 1));
      for (int c = 0; c < NUM_CLASSES; c++) cfg[p].pcp_to_class[3*c+:3] = class_t'($urandom);
      cfg[p].express_classes = 8'($urandom);
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // One request per cycle with the output always ready
    @(negedge clk);
    for (int i = 0; i < 200; i++) begin
      hdr_req_t req;
      expect_t  e;
      req = random_req();
      ingress_parser_hdr_valid = 1'b1;
      ingress_parser_hdr = req;
      e.ctx = req.ctx;
      e.port = req.port;
      e.parse = model(req, cfg[req.port]);
      expect_q.push_back(e);
      @(negedge clk);
      if (!parser_ingress_hdr_ready) begin
        $error("request refused with the output ready");
        errors++;
      end
    end
    ingress_parser_hdr_valid = 1'b0;

    // Backpressure from the lookup side
    stall_pct = 60;
    for (int i = 0; i < 300; i++) send(random_req());
    stall_pct = 0;
    repeat (20) @(posedge clk);

    if (expect_q.size() != 0 || checked != 500) begin
      $error("%0d results checked, %0d missing", checked, expect_q.size());
      errors++;
    end
    if (errors == 0) $display("PASS parser");
    else $fatal(1, "FAIL parser with %0d errors", errors);
    $finish;
  end

endmodule
