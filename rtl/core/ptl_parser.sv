// Header parser: addresses, 802.1Q tag, EtherType, class and express kind
module ptl_parser
  import ptl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     ingress_parser_hdr_valid,
    input  hdr_req_t ingress_parser_hdr,
    output logic     parser_ingress_hdr_ready,

    output logic   parser_fdb_valid,
    output ctx_t   parser_fdb_ctx,
    output port_t  parser_fdb_port,
    output parse_t parser_fdb_parse,
    input  logic   fdb_parser_ready,

    input port_cfg_t [NUM_PORTS-1:0] cfg
);

  localparam logic [15:0] TPID_8021Q = 16'h8100;

  typedef logic [31:0][7:0] hdr_bytes_t;

  // Only the first 18 header bytes, the tag's DEI and the class fields of the
  // port configuration are used here
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_bytes_t hdr_bytes;
  port_cfg_t port_cfg;
  logic [15:0] tci;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] type_or_tpid;
  logic has_tag;
  logic [2:0] pcp;
  parse_t parse;
  logic load;

  assign hdr_bytes = hdr_bytes_t'(ingress_parser_hdr.header);
  always_comb begin
    port_cfg = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ingress_parser_hdr.port == port_t'(p)) begin
        port_cfg = cfg[p];
      end
    end
  end

  // Field extraction
  assign type_or_tpid = {hdr_bytes[12], hdr_bytes[13]};
  assign tci = {hdr_bytes[14], hdr_bytes[15]};
  assign has_tag = (type_or_tpid == TPID_8021Q);
  assign pcp = has_tag ? tci[15:13] : 3'd0;

  // A priority tag (VID 0) takes the port VID like an untagged frame
  always_comb begin
    parse.da = {hdr_bytes[0], hdr_bytes[1], hdr_bytes[2], hdr_bytes[3], hdr_bytes[4], hdr_bytes[5]};
    parse.sa = {
      hdr_bytes[6], hdr_bytes[7], hdr_bytes[8], hdr_bytes[9], hdr_bytes[10], hdr_bytes[11]
    };
    parse.vlan_tagged = has_tag;
    parse.pcp = pcp;
    parse.vid = (has_tag && (tci[VID_W-1:0] != '0)) ? tci[VID_W-1:0] : port_cfg.pvid;
    parse.ethertype = has_tag ? {hdr_bytes[16], hdr_bytes[17]} : type_or_tpid;
    parse.tclass = ingress_parser_hdr.class_valid ? ingress_parser_hdr.tclass :
        port_cfg.pcp_to_class[CLASS_W*pcp+:CLASS_W];
    parse.express = port_cfg.express_classes[parse.tclass];
    parse.da_multicast = hdr_bytes[0][0];
    parse.da_broadcast = (parse.da == '1);
  end

  // Output stage
  assign parser_ingress_hdr_ready = !parser_fdb_valid || fdb_parser_ready;
  assign load = ingress_parser_hdr_valid && parser_ingress_hdr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_fdb_valid <= 1'b0;
    end else if (parser_ingress_hdr_ready) begin
      parser_fdb_valid <= ingress_parser_hdr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      parser_fdb_ctx   <= ingress_parser_hdr.ctx;
      parser_fdb_port  <= ingress_parser_hdr.port;
      parser_fdb_parse <= parse;
    end
  end

endmodule
