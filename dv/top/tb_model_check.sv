// Hand cases for the hub reference model and scoreboard
`timescale 1ns / 1ps

module tb_model_check;
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
  import ptl_tb_model_pkg::*;

  hub_model    model;
  int unsigned next_id = 1;

  function automatic mac_t station(input int port, input int index);
    return 48'h0200_0000_0000 | (48'(port) << 8) | 48'(index);
  endfunction

  function automatic tb_frame frame_of(input int port, input mac_t da, input mac_t sa,
                                       input int unsigned length, input logic [11:0] vid = 12'd1,
                                       input logic [2:0] pcp = 3'd0);
    tb_frame frame;
    frame = new();
    frame.id = next_id++;
    frame.in_port = port;
    frame.data = build_frame(da, sa, 1, pcp, vid, length, frame.id);
    return frame;
  endfunction

  function automatic port_mask_t mask_of(input copy_c copies[$]);
    port_mask_t mask;
    mask = '0;
    foreach (copies[i]) mask[copies[i].out_port] = 1'b1;
    return mask;
  endfunction

  task automatic expect_mask(input tb_frame frame, input port_mask_t expected, input string what);
    copy_c        copies [$];
    drop_reason_e reason;
    reason = model.predict(frame, copies);
    if (reason != DROP_NONE) tb_error($sformatf("%s: dropped as %s", what, reason.name()));
    if (mask_of(copies) != expected)
      tb_error($sformatf("%s: copies to %b, expected %b", what, mask_of(copies), expected));
  endtask

  task automatic expect_drop(input tb_frame frame, input drop_reason_e expected, input string what);
    copy_c        copies [$];
    drop_reason_e reason;
    reason = model.predict(frame, copies);
    if (reason != expected)
      tb_error($sformatf("%s: reason %s, expected %s", what, reason.name(), expected.name()));
    if (copies.size() != 0)
      tb_error($sformatf("%s: %0d copies of a dropped frame", what, copies.size()));
  endtask

  task automatic check_forwarding();
    tb_frame frame;
    port_mask_t all;
    all   = '1;
    model = new();

    // Broadcast floods every member but the ingress port
    expect_mask(frame_of(3, 48'hFFFF_FFFF_FFFF, station(3, 0), 64), all & ~11'(1 << 3),
                "broadcast");

    // Unknown unicast floods, then the learned station is reached alone
    expect_mask(frame_of(5, station(4, 0), station(5, 0), 64), all & ~11'(1 << 5),
                "unknown unicast");
    expect_mask(frame_of(3, station(5, 0), station(3, 1), 64), 11'(1 << 5), "learned unicast");
    expect_drop(frame_of(3, station(3, 0), station(3, 1), 64), DROP_NO_ROUTE,
                "unicast back to its own port");

    // A station that moves is learned again
    expect_mask(frame_of(7, 48'hFFFF_FFFF_FFFF, station(3, 0), 64), all & ~11'(1 << 7),
                "broadcast after a move");
    expect_mask(frame_of(0, station(3, 0), station(0, 0), 64), 11'(1 << 7), "unicast after a move");

    // Static entries win over learning and reach groups
    model.add_static(station(9, 9), 12'd1, 11'(1 << 2));
    expect_mask(frame_of(2, 48'hFFFF_FFFF_FFFF, station(9, 9), 64), all & ~11'(1 << 2),
                "static source");
    expect_mask(frame_of(1, station(9, 9), station(1, 0), 64), 11'(1 << 2), "static unicast");
    model.add_static(48'h0100_5E00_0001, 12'd1, 11'b100_0000_0110);
    expect_mask(frame_of(1, 48'h0100_5E00_0001, station(1, 0), 64), 11'b100_0000_0100,
                "group without its ingress");
    expect_mask(frame_of(0, 48'h0100_5E00_0002, station(0, 0), 64), all & ~11'(1),
                "unknown group floods");

    // VLAN members limit the flood, and a non-member drops
    model.vlan_members[7] = 11'b000_1001_0011;
    expect_mask(frame_of(1, 48'hFFFF_FFFF_FFFF, station(1, 2), 64, 12'd7), 11'b000_1001_0001,
                "VLAN flood");
    expect_drop(frame_of(2, 48'hFFFF_FFFF_FFFF, station(2, 2), 64, 12'd7), DROP_VLAN, "non-member");

    // Receive checks on the uplinks
    frame = frame_of(8, station(1, 2), station(8, 0), 59);
    expect_drop(frame, DROP_RUNT, "runt");
    frame = frame_of(8, station(1, 2), station(8, 0), 1519);
    expect_drop(frame, DROP_OVERSIZE, "oversize");
    frame = frame_of(9, station(1, 0), station(9, 0), 1518);
    expect_mask(frame, 11'(1 << 1), "longest frame");
    frame = frame_of(9, station(1, 2), station(9, 0), 300);
    frame.bad_fcs = 1;
    expect_drop(frame, DROP_CRC, "bad FCS");

    // Directed host frames skip the lookup
    frame = frame_of(HOST_PORT, station(1, 2), station(HOST_PORT, 0), 100);
    frame.directed = 1;
    frame.dest_mask = 10'b11_0000_0001;
    expect_mask(frame, 11'b011_0000_0001, "directed");

    if (model.drops[8][DROP_RUNT] != 1 || model.drops[9][DROP_CRC] != 1 || model.drops[2][DROP_VLAN] != 1)
      tb_error("drop counts do not match the cases");
  endtask

  // The scoreboard keeps order per ingress port and class, and no more
  task automatic check_scoreboard();
    scoreboard   board;
    copy_c       copy;
    tb_frame     seen;
    bytes_t      data          [4];
    int unsigned errors_before;
    board = new();
    for (int n = 0; n < 4; n++) begin
      copy = new();
      copy.id = 100 + n;
      copy.in_port = n < 2 ? 1 : 2;
      copy.out_port = 5;
      copy.tclass = 0;
      data[n] = build_frame(station(5, 0), station(copy.in_port, 0), 1, 0, 1, 64, copy.id);
      copy.data = data[n];
      board.expect_copy(copy);
    end

    // Frames of different ingress ports in any order
    errors_before = tb_errors;
    for (int n = 2; n < 4; n++) begin
      seen = new();
      seen.id = 100 + n;
      seen.data = data[n];
      board.observe(5, seen);
    end
    if (tb_errors != errors_before)
      tb_error("scoreboard refused frames of different ingress ports in any order");

    // Frame 101 overtakes frame 100 of the same port and class
    board.quiet = 1;
    seen = new();
    seen.id = 101;
    seen.data = data[1];
    board.observe(5, seen);
    if (board.errors != 1)
      tb_error("scoreboard missed a frame overtaken within its ingress port and class");
    board.observe(5, seen);
    if (board.errors != 2) tb_error("scoreboard missed a duplicate");
    board.final_check();
    if (board.errors != 2) tb_error("scoreboard counted the overtaken frame as missing too");
    board.quiet = 0;
  endtask

  initial begin
    rng_seed(1);
    check_forwarding();
    check_scoreboard();
    if (tb_errors == 0) $display("PASS model_check");
    $finish;
  end

endmodule
