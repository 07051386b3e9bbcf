// Testbench models run against each other, without the hub
`timescale 1ns / 1ps

module tb_bfm_loop;
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
  import ptl_tb_model_pkg::*;

  logic        [ 1:0] link_clk;
  logic        [ 1:0] xgmii_clk;
  logic               host_clk;
  logic        [ 1:0] pcs_up;
  logic        [15:0] link_data    [2];
  logic        [ 1:0] link_k       [2];
  logic        [63:0] xgmii_d      [2];
  logic        [ 7:0] xgmii_c      [2];
  int                 ppm          [4];
  int                 phase        [4];
  scoreboard          board;
  string              test;
  int                 seed;
  int unsigned        next_id = 1;
  int unsigned        bad_seen = 0;

  // Both ends of a link share its clock, as the PCS hands data over in the
  // port clock domain.
  ptl_tb_clock u_link_clock (
      .ppm(ppm[0]),
      .phase_ps(phase[0]),
      .clk(link_clk[0])
  );
  ptl_tb_clock u_xgmii_clock (
      .ppm(ppm[2]),
      .phase_ps(phase[2]),
      .clk(xgmii_clk[0])
  );
  assign link_clk[1]  = link_clk[0];
  assign xgmii_clk[1] = xgmii_clk[0];
  ptl_tb_clock u_host_clock (
      .ppm(0),
      .phase_ps(5),
      .clk(host_clk)
  );

  // Links cross over, each side on its own clock
  ptl_tb_link_bfm #(
      .PORT(0)
  ) u_link0 (
      .clk       (link_clk[0]),
      .peer_rst_n(1'b1),
      .pcs_up    (pcs_up[0]),
      .tx_data   (link_data[0]),
      .tx_k      (link_k[0]),
      .rx_data   (link_data[1]),
      .rx_k      (link_k[1])
  );

  ptl_tb_link_bfm #(
      .PORT(1)
  ) u_link1 (
      .clk       (link_clk[1]),
      .peer_rst_n(1'b1),
      .pcs_up    (pcs_up[1]),
      .tx_data   (link_data[1]),
      .tx_k      (link_k[1]),
      .rx_data   (link_data[0]),
      .rx_k      (link_k[0])
  );

  ptl_tb_xgmii_bfm #(
      .UPLINK(0)
  ) u_xgmii0 (
      .clk       (xgmii_clk[0]),
      .peer_rst_n(1'b1),
      .txd       (xgmii_d[0]),
      .txc       (xgmii_c[0]),
      .rxd       (xgmii_d[1]),
      .rxc       (xgmii_c[1])
  );

  ptl_tb_xgmii_bfm #(
      .UPLINK(1)
  ) u_xgmii1 (
      .clk       (xgmii_clk[1]),
      .peer_rst_n(1'b1),
      .txd       (xgmii_d[1]),
      .txc       (xgmii_c[1]),
      .rxd       (xgmii_d[0]),
      .rxc       (xgmii_c[0])
  );

  logic [               63:0] axis_data;
  logic [                7:0] axis_keep;
  logic                       axis_last;
  logic [HOST_TUSER_IN_W-1:0] axis_user;
  logic                       axis_valid;
  logic                       axis_ready;

  ptl_tb_axis_source u_source (
      .clk   (host_clk),
      .rst_n (1'b1),
      .tdata (axis_data),
      .tkeep (axis_keep),
      .tlast (axis_last),
      .tuser (axis_user),
      .tvalid(axis_valid),
      .tready(axis_ready)
  );

  // The sideband of the hub side names the host port on first beats
  logic loop_first = 1'b1;

  always @(posedge host_clk) if (axis_valid && axis_ready) loop_first <= axis_last;

  ptl_tb_axis_sink u_sink (
      .clk   (host_clk),
      .rst_n (1'b1),
      .hold  (1'b0),
      .tdata (axis_data),
      .tkeep (axis_keep),
      .tlast (axis_last),
      .tuser (loop_first ? {3'b000, port_t'(HOST_PORT), 3'd0, 78'd0} : '0),
      .tvalid(axis_valid),
      .tready(axis_ready)
  );

  // Traffic from one port to its partner
  task automatic send(input int from, input int to, input int unsigned length,
                      input int unsigned tclass, input bit express, input bit bad_fcs);
    tb_frame frame;
    copy_c   copy;
    frame = new();
    frame.id = next_id++;
    frame.in_port = from;
    frame.tclass = tclass;
    frame.express = express;
    frame.bad_fcs = bad_fcs;
    frame.data = build_frame(48'h0200_0000_0000 | 48'(to), 48'h0200_0000_0000 | 48'(from), 0, 0, 0,
                             length, frame.id);
    if (!bad_fcs) begin
      copy = new();
      copy.id = frame.id;
      copy.in_port = from;
      copy.out_port = to;
      copy.tclass = tclass;
      copy.express = express && to < NUM_LINKS;
      copy.data = frame.data;
      board.expect_copy(copy);
    end
    tx_queue[from].push_back(frame);
  endtask

  function automatic int partner(input int port);
    if (port == 0) return 1;
    if (port == 1) return 0;
    if (port == UPLINK_PORT_BASE) return UPLINK_PORT_BASE + 1;
    if (port == UPLINK_PORT_BASE + 1) return UPLINK_PORT_BASE;
    return port;
  endfunction

  // Collect what arrived
  always @(posedge host_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (rx_queue[p].size() != 0) begin
        tb_frame frame;
        frame = rx_queue[p].pop_front();
        if (p >= UPLINK_PORT_BASE && p < HOST_PORT && frame.bad_fcs) bad_seen++;
        else board.observe(p, frame);
      end
      while (lost_queue[p].size() != 0) board.make_optional(lost_queue[p].pop_front().id);
    end
  end

  // Checksum examples of the specification
  task automatic check_examples();
    bytes_t        data;
    logic   [31:0] crc;
    logic   [15:0] check;
    data = '{8'h0F, 8'h00, 8'h50, 8'h40, 8'h11, 8'h22, 8'h33, 8'h44, 8'hFD};
    crc  = crc32_bytes(data);
    if (crc != 32'h33B2_BE4A) tb_error($sformatf("link CRC example gives %08x", crc));
    data  = '{8'h10, 8'h00, 8'h01, 8'h23};
    check = crc16_bytes(data);
    if (check != 16'hB857) tb_error($sformatf("control block check example gives %04x", check));
  endtask

  initial begin
    int unsigned frames;
    int unsigned bad_sent;
    longint      limit;
    if (!$value$plusargs("test=%s", test)) test = "bfm_loop";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng_seed(seed);
    knobs_default();
    for (int i = 0; i < 4; i++) begin
      ppm[i]   = int'(rand_range(0, 200)) - 100;
      phase[i] = rand_range(1, 6000);
    end
    board  = new();
    pcs_up = 2'b00;
    check_examples();
    begin
      tb_frame corpus[$];
      load_eth_corpus(repo_path("dv/tests/cases/hub/eth_frames.hex"), corpus);
      $display("corpus: %0d frames, %0d link checks", corpus.size(), check_link_corpus(
               repo_path("dv/tests/cases/hub/link_checks.hex")));
    end

    if (test == "bfm_loop_errors") begin
      for (int i = 0; i < 2; i++) begin
        link_ber_ppm[i] = 5;
        link_rx_ber_ppm[i] = 5;
        link_ctrl_err_pct[i] = 3;
        link_drop_ack_pct[i] = 5;
        link_drop_credit_pct[i] = 5;
        link_rx_space[i] = 30;
        link_return_delay[i] = 50;
      end
    end

    #100;
    pcs_up   = 2'b11;
    frames   = test == "bfm_loop_errors" ? 300 : 200;
    bad_sent = 0;
    for (int n = 0; n < frames; n++) begin
      int from;
      int unsigned length;
      bit express;
      length = rand_range(60, 1518);
      from = rand_range(0, 1);
      express = rand_pct(30);
      send(from, partner(from), length, express ? 7 : rand_range(0, 5), express, 0);
      from = UPLINK_PORT_BASE + rand_range(0, 1);
      if (rand_pct(10)) begin
        send(from, partner(from), length, 0, 0, 1);
        bad_sent++;
      end else begin
        send(from, partner(from), length, 0, 0, 0);
      end
      send(HOST_PORT, HOST_PORT, length, 0, 0, 0);
      if (n % 20 == 19) #(rand_range(0, 3000));
    end

    // Take one link down and up in mid-traffic
    if (test == "bfm_loop_errors") begin
      #5000;
      pcs_up[0] = 0;
      #2000;
      pcs_up[0] = 1;
      for (int n = 0; n < 40; n++) send(1, 0, rand_range(60, 1518), 2, 0, 0);
    end

    limit = 0;
    while ((board.pending(
        0
    ) != 0 || !tx_idle(
        0
    ) || !tx_idle(
        1
    )) && limit < 4_000_000) begin
      #100;
      limit += 100;
    end
    #2000;
    board.final_check();
    if (bad_seen != bad_sent)
      tb_error($sformatf("uplinks saw %0d bad frames, %0d were sent", bad_seen, bad_sent));
    if (board.pending(0) != 0) tb_error($sformatf("%0d frames never arrived", board.pending(0)));
    $display("links: replays %0d %0d, naks %0d %0d, crc errors %0d %0d, optional missed %0d",
             link_replays[0], link_replays[1], link_naks_sent[0], link_naks_sent[1],
             link_crc_errors[0], link_crc_errors[1], board.optional_missed);
    if (tb_errors == 0) $display("PASS %s", test);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "watchdog: %s did not finish", test);
  end

endmodule
