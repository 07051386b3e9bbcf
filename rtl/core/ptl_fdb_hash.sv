// FDB set index: CRC-16/CCITT-FALSE over the MAC and the VID
module ptl_fdb_hash
  import ptl_pkg::*;
#(
    parameter int unsigned SET_W = FDB_SET_W
) (
    input  mac_t             mac,
    input  vid_t             vid,
    output logic [SET_W-1:0] set
);

  localparam int unsigned KEY_BYTES = 8;

  logic [8*KEY_BYTES-1:0] key;
  // Only the low bits index the set
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] crc;
  /* verilator lint_on UNUSEDSIGNAL */

  // MAC bytes in wire order, then the VID high byte first
  assign key = {
    vid[7:0],
    4'h0,
    vid[VID_W-1:8],
    mac[7:0],
    mac[15:8],
    mac[23:16],
    mac[31:24],
    mac[39:32],
    mac[47:40]
  };

  ptl_crc16 #(
      .BYTES(KEY_BYTES)
  ) u_crc (
      .crc_in (16'hFFFF),
      .data   (key),
      .nbytes (4'(KEY_BYTES)),
      .crc_out(crc)
  );

  assign set = crc[SET_W-1:0];

endmodule
