// Corner cases and protocol model cases

// Port activity seen at the pins
int unsigned corner_link_starts [NUM_LINKS];
int unsigned corner_uplink_starts[NUM_UPLINKS];
int unsigned corner_host_beats = 0;

for (genvar i = 0; i < NUM_LINKS; i++) begin : g_corner_link_watch
  always @(negedge link_clk[i])
    if (link_tx_k[i] == 2'b11 && link_tx_data[i] == {K_SLF, K_SLF}) corner_link_starts[i]++;
end

for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_corner_uplink_watch
  always @(negedge xgmii_clk[j])
    for (int lane = 0; lane < 8; lane += 4)
      if (xgmii_txc[j][lane] === 1'b1 && xgmii_txd[j][8*lane+:8] == 8'hFB) corner_uplink_starts[j]++;
end

always @(negedge host_clk) if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) corner_host_beats++;

localparam int STAT_CELL_CORRECTED = STAT_BUFFER_BASE + 0;
localparam int STAT_CELL_UNCORRECTABLE = STAT_BUFFER_BASE + 1;

// Cell RAM damage
// Both banks hold one word per cell, and the lowest SECDED code word of each
// word starts at bit 0. We flip the same bits in every word of both banks,
// which is safe only while one frame is stored, because a free cell is
// written again before it is read.
task automatic corner_damage_cells(input bit double_error);
  int unsigned cells;
  cells = $size(u_hub.u_bufmgr.u_cellram.u_bank0.g_flops.mem);
  @(negedge core_clk);
  for (int word = 0; word < cells; word++) begin
    u_hub.u_bufmgr.u_cellram.u_bank0.g_flops.mem[word][0] ^= 1'b1;
    u_hub.u_bufmgr.u_cellram.u_bank1.g_flops.mem[word][0] ^= 1'b1;
    if (double_error) begin
      u_hub.u_bufmgr.u_cellram.u_bank0.g_flops.mem[word][1] ^= 1'b1;
      u_hub.u_bufmgr.u_cellram.u_bank1.g_flops.mem[word][1] ^= 1'b1;
    end
  end
  $display("%t cell ECC: %s error placed in every word of %0d cells", $realtime,
           double_error ? "double-bit" : "single-bit", cells);
endtask

// A frame whose copies must all end aborted or poisoned. The model still sees
// it, so learning and counts stay in step, but the scoreboard expects no good
// copy anywhere.
task automatic corner_send_poisoned(input tb_frame frame, output port_mask_t ports);
  copy_c copies[$];
  void'(model.predict(frame, copies));
  ports = '0;
  foreach (copies[i]) begin
    ports[copies[i].out_port] = 1'b1;
    if (copies[i].out_port >= NUM_LINKS) board.expect_poison(copies[i].out_port, frame.id);
  end
  tx_queue[frame.in_port].push_back(frame);
endtask

function automatic bit corner_link_aborted(input int link, input int unsigned id);
  foreach (link_aborted_ids[link][i]) if (link_aborted_ids[link][i] == id) return 1;
  return 0;
endfunction

// Credit in hand toward a link once everything sent has come back
task automatic corner_check_credit_rest(input int link, input int tclass, input string what);
  logic [31:0] counts;
  window_command(WIN_CREDIT, OP_READ, 8 * link + tclass);
  reg_read(WIN_CREDIT + WIN_DATA0 + 4, counts);
  if (16'(counts[15:0] - counts[31:16]) != 16'(link_rx_space[link]))
    tb_error($sformatf(
             "%s: link %0d class %0d holds %0d credits at rest (G %0d, C %0d), space %0d",
             what,
             link,
             tclass,
             16'(counts[15:0] - counts[31:16]),
             counts[15:0],
             counts[31:16],
             link_rx_space[link]
             ));
endtask

task automatic corner_check_first_error(input int kind, input string what);
  logic [31:0] status;
  logic [31:0] first;
  logic [31:0] index;
  reg_read(REG_ERR_STATUS, status);
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, index);
  $display("%s: ERR_STATUS %08x, ERR_FIRST %08x (port %0d, kind %0d), index %0d", what, status,
           first, first[11:8], first[4:0], index[15:0]);
  if (!status[kind]) tb_error($sformatf("%s: ERR_STATUS %08x lacks bit %0d", what, status, kind));
  if (!first[31] || first[4:0] != 5'(kind))
    tb_error($sformatf("%s: ERR_FIRST %08x does not capture kind %0d", what, first, kind));
  if (kind == ERR_CELL_ECC && index[15:0] >= NUM_CELLS)
    tb_error($sformatf("%s: ERR_FIRST_INDEX %0d is no cell", what, index[15:0]));

  // Re-arm the capture and clear the status for the next round
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_write(REG_ERR_STATUS, 32'(1) << kind);
endtask

// Frames and bytes sent, where a poisoned copy may or may not count as sent
task automatic corner_check_tx_counters(input int unsigned poisoned[NUM_PORTS]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned frames;
    stat_read(stat_index(p, STAT_TX_FRAMES), frames);
    if (frames < board.sent_frames[p] || frames > board.sent_frames[p] + poisoned[p])
      tb_error($sformatf(
               "port %0d: %0d frames sent by the counter, %0d good and %0d poisoned seen",
               p,
               frames,
               board.sent_frames[p],
               poisoned[p]
               ));
  end
endtask

// Cell ECC while one frame is partly sent on two ports. Two links carry the
// first frame, uplink 8 and the host port the second, and the host stream is
// stalled inside its frame while the cells are damaged.
task automatic test_cell_ecc(input bit double_error);
  int                     link_a;
  int                     link_b;
  int unsigned            poisoned     [NUM_PORTS];
  longint unsigned        corrected    [2];
  longint unsigned        uncorrectable[2];
  longint unsigned        poison_drops [NUM_PORTS][2];
  port_mask_t             targets      [2];
  tb_frame                frames       [2];
  int unsigned            starts       [NUM_LINKS];
  int unsigned            uplink_start;
  int unsigned            beats;
  realtime                began;

  allowed_errors = double_error ? 32'(1) << ERR_CELL_ECC : 32'h0;
  check_tx_stats = 0;
  link_a = rand_range(0, NUM_LINKS - 1);
  do link_b = rand_range(0, NUM_LINKS - 1); while (link_b == link_a);
  targets[0] = (port_mask_t'(1) << link_a) | (port_mask_t'(1) << link_b);
  targets[1] = (port_mask_t'(1) << UPLINK_PORT_BASE) | (port_mask_t'(1) << HOST_PORT);
  foreach (poisoned[p]) poisoned[p] = 0;
  learn_stations();
  fdb_insert(group_mac(60), 12'd1, targets[0], 1);
  fdb_insert(group_mac(61), 12'd1, targets[1], 1);
  drain();
  check_free_lists();

  for (int round = 0; round < 2; round++) begin
    port_mask_t sent_to;
    stat_read(STAT_CELL_CORRECTED, corrected[0]);
    stat_read(STAT_CELL_UNCORRECTABLE, uncorrectable[0]);
    for (int p = 0; p < NUM_PORTS; p++)
      if (targets[round][p]) stat_read(stat_index(p, STAT_DROP_BASE + DROP_POISON), poison_drops[p][0]);

    frames[round] = make_frame(UPLINK_PORT_BASE + 1, group_mac(60 + round), 1518, 3'd1);
    starts = corner_link_starts;
    uplink_start = corner_uplink_starts[0];
    beats = corner_host_beats;
    if (round == 1) host_sink_hold = 1'b1;
    if (double_error) corner_send_poisoned(frames[round], sent_to);
    else void'(send(frames[round]));

    // Wait until both copies are on the wire
    began = $realtime;
    if (round == 0) begin
      while ((corner_link_starts[link_a] == starts[link_a] ||
              corner_link_starts[link_b] == starts[link_b]) && $realtime - began < 20_000)
        #10;
      #300;
    end else begin
      while (corner_uplink_starts[0] == uplink_start && $realtime - began < 20_000) #1;
      host_sink_hold = 1'b0;
      while (corner_host_beats - beats < 2 && $realtime - began < 20_000) #1;
      host_sink_hold = 1'b1;
    end
    if ($realtime - began > 20_000) begin
      tb_error($sformatf("cell ECC round %0d: copies did not start", round));
      host_sink_hold = 1'b0;
      continue;
    end
    corner_damage_cells(double_error);
    if (round == 1) begin
      #1000;
      if (corner_host_beats - beats >= (1518 + 7) / 8)
        tb_error("cell ECC: the host took the whole frame while stalled");
      host_sink_hold = 1'b0;
    end
    drain();
    check_free_lists();

    // Outcome of each copy
    stat_read(STAT_CELL_CORRECTED, corrected[1]);
    stat_read(STAT_CELL_UNCORRECTABLE, uncorrectable[1]);
    $display("cell ECC round %0d: %0d words corrected, %0d uncorrectable", round,
             corrected[1] - corrected[0], uncorrectable[1] - uncorrectable[0]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!targets[round][p]) continue;
      stat_read(stat_index(p, STAT_DROP_BASE + DROP_POISON), poison_drops[p][1]);
      if (poison_drops[p][1] - poison_drops[p][0] != (double_error ? 1 : 0))
        tb_error($sformatf(
                 "cell ECC: port %0d counts %0d poisoned copies",
                 p,
                 poison_drops[p][1] - poison_drops[p][0]
                 ));
      if (!double_error) continue;
      poisoned[p]++;
      if (p < NUM_LINKS) begin
        if (!corner_link_aborted(p, frames[round].id))
          tb_error($sformatf("cell ECC: link %0d did not end frame %0d with an abort", p,
                             frames[round].id));
      end else if (!board.poison_seen.exists(board.key_of(p, frames[round].id))) begin
        tb_error($sformatf("cell ECC: port %0d sent no poisoned copy of frame %0d", p,
                           frames[round].id));
      end
    end
    if (double_error) begin
      if (uncorrectable[1] - uncorrectable[0] < 2)
        tb_error("cell ECC: fewer uncorrectable words counted than copies damaged");
      corner_check_first_error(ERR_CELL_ECC, $sformatf("cell ECC round %0d", round));
    end else begin
      if (corrected[1] == corrected[0]) tb_error("cell ECC: no corrected word counted");
      if (uncorrectable[1] != uncorrectable[0])
        tb_error("cell ECC: a single-bit error counted as uncorrectable");
    end
    if (round == 0) begin
      corner_check_credit_rest(link_a, 1, "cell ECC");
      corner_check_credit_rest(link_b, 1, "cell ECC");
    end
  end

  // The ports carry good frames again
  for (int round = 0; round < 2; round++)
    void'(send(make_frame(UPLINK_PORT_BASE + 1, group_mac(60 + round), rand_range(60, 1518), 3'd1)));
  drain();
  corner_check_tx_counters(poisoned);
endtask

task automatic run_corner_test(input string name, output bit found);
  found = 1;
  case (name)
    "cell_ecc_double": test_cell_ecc(1);
    "cell_ecc_single": test_cell_ecc(0);
    default: found = 0;
  endcase
endtask
