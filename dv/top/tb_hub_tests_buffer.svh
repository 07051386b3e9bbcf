// Buffer faults and clean-up

localparam int STAT_QLINK_RECOVERED = STAT_BUFFER_BASE + 10;
localparam int STAT_QLINK_LOST = STAT_BUFFER_BASE + 11;

function automatic bit audit_busy_bit(input logic [31:0] status);
  return status[STATUS_AUDIT_BUSY];
endfunction

// Leak audit enable off: wait for the sweep in progress to end
task automatic audit_off_idle(output realtime waited);
  logic    [31:0] status;
  realtime        start;
  reg_write(REG_AUDIT_CFG, 32'h0);
  start = $realtime;
  do begin
    #2000;
    reg_read(REG_STATUS, status);
  end while (audit_busy_bit(
      status
  ) && $realtime - start < 250_000);
  waited = $realtime - start;
  if (audit_busy_bit(status))
    tb_error($sformatf("audit_busy still set %0.0f ns after the audit was disabled", waited));
endtask

// STATUS.audit_busy follows the leak audit sweep
task automatic test_audit_busy();
  logic            [31:0] status;
  longint unsigned        sweeps_before;
  longint unsigned        sweeps_after;
  realtime                waited;

  // Enabled after reset, so sweeps run back to back
  for (int n = 0; n < 5; n++) begin
    reg_read(REG_STATUS, status);
    if (!audit_busy_bit(status))
      tb_error($sformatf("STATUS %08x: audit_busy clear while the audit is enabled", status));
    #7000;
  end

  // Some traffic, then the enable off: the running sweep ends, then idle
  learn_stations();
  unicast_sweep(200);
  audit_off_idle(waited);
  $display("audit_busy: cleared %0.0f ns after the audit was disabled", waited);
  stat_read(STAT_AUDIT_SWEEPS, sweeps_before);
  for (int n = 0; n < 10; n++) begin
    #10_000;
    reg_read(REG_STATUS, status);
    if (audit_busy_bit(status))
      tb_error($sformatf("STATUS %08x: audit_busy set with the audit disabled and idle", status));
  end
  stat_read(STAT_AUDIT_SWEEPS, sweeps_after);
  if (sweeps_after != sweeps_before)
    tb_error($sformatf("%0d audit sweeps counted while disabled", sweeps_after - sweeps_before));

  // Enabled again: busy at once, and sweeps are counted
  reg_write(REG_AUDIT_CFG, 32'h1);
  reg_read(REG_STATUS, status);
  if (!audit_busy_bit(status))
    tb_error($sformatf("STATUS %08x: audit_busy clear after the audit was enabled", status));
  wait_audit_sweeps(1, "after the enable");
  unicast_sweep(100);
endtask

// Both coded copies of one queue link entry damaged in mid-traffic. The
// queue is cut, the error is captured, and the queue sweep gives back the
// copies behind the cut.
int unsigned qlink_fault_queue = 0;
int unsigned qlink_fault_desc = 0;
bit qlink_fault_done = 0;

task automatic qlink_damage(input realtime give_up_ns);
  realtime        start;
  logic    [31:0] status;
  start = $realtime;
  while (!qlink_fault_done && $realtime - start < give_up_ns) begin
    @(posedge core_clk);
    #0.1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (u_hub.u_eqm.queue_count[q] >= 3 && !u_hub.u_eqm.queue_busy[q] &&
          !u_hub.u_eqm.queue_down[q]) begin
        automatic int unsigned d = u_hub.u_eqm.queue_head[q].desc;
        u_hub.u_eqm.u_link_ram.g_flops.mem[d][0] = ~u_hub.u_eqm.u_link_ram.g_flops.mem[d][0];
        u_hub.u_eqm.u_link_ram.g_flops.mem[d][5] = ~u_hub.u_eqm.u_link_ram.g_flops.mem[d][5];
        u_hub.u_eqm.u_copy_ram.g_flops.mem[d][2] = ~u_hub.u_eqm.u_copy_ram.g_flops.mem[d][2];
        u_hub.u_eqm.u_copy_ram.g_flops.mem[d][9] = ~u_hub.u_eqm.u_copy_ram.g_flops.mem[d][9];
        qlink_fault_queue = q;
        qlink_fault_desc = d;
        qlink_fault_done = 1;
        $display("%t queue link fault: queue %0d (port %0d class %0d), head desc %0d, %0d queued",
                 $realtime, q, q / NUM_CLASSES, q % NUM_CLASSES, d, u_hub.u_eqm.queue_count[q]);
        break;
      end
    end
  end
  if (!qlink_fault_done) return;

  // Every copy queued to this port up to the cut may be lost
  while (!u_hub.u_eqm.queue_cut[qlink_fault_queue]) @(posedge core_clk);
  board.make_egress_optional(qlink_fault_queue / NUM_CLASSES);
  $display("%t queue %0d cut", $realtime, qlink_fault_queue);

  // The queue sweep shows as audit_busy until it ends. STATUS reaches the
  // APB side through a synchronizer, so the first read waits a little.
  start = $realtime;
  #500;
  reg_read(REG_STATUS, status);
  if (!audit_busy_bit(status))
    tb_error($sformatf("STATUS %08x: audit_busy clear after the cut", status));
  do begin
    #2000;
    reg_read(REG_STATUS, status);
  end while (audit_busy_bit(
      status
  ) && $realtime - start < 200_000);
  if (audit_busy_bit(status)) tb_error("queue sweep still running 200 us after the cut");
  $display("queue sweep: audit_busy clear %0.0f ns after the cut", $realtime - start);
endtask

task automatic test_qlink_double();
  logic            [31:0] status;
  logic            [31:0] first;
  logic            [31:0] first_index;
  longint unsigned        lost;
  longint unsigned        recovered;
  realtime                waited;

  allowed_errors = 32'h1 << ERR_QLINK_ECC;
  learn_stations();
  program_groups(8);

  // Leak audit off, so audit_busy shows the queue sweep alone
  audit_off_idle(waited);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_read(REG_ERR_FIRST, first);
  if (first[31]) tb_error($sformatf("ERR_FIRST %08x holds an error before the fault", first));

  fork
    all_traffic(test_frames, 2000, 60, 1518, 30, 8'h3F);
    qlink_damage(400_000);
  join
  if (!qlink_fault_done) tb_error("no queue held three copies, so no fault was placed");

  // Reported once, with first-error capture
  reg_read(REG_ERR_STATUS, status);
  if (!status[ERR_QLINK_ECC]) tb_error($sformatf("ERR_STATUS %08x without queue link ECC", status));
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, first_index);
  if (!first[31] || first[4:0] != 5'(ERR_QLINK_ECC) ||
      first[11:8] != 4'(qlink_fault_queue / NUM_CLASSES) ||
      first_index[15:0] != 16'(qlink_fault_desc))
    tb_error($sformatf(
             "ERR_FIRST %08x index %0d, expected kind %0d port %0d index %0d",
             first,
             first_index[15:0],
             ERR_QLINK_ECC,
             qlink_fault_queue / NUM_CLASSES,
             qlink_fault_desc
             ));
  stat_read(STAT_QLINK_LOST, lost);
  stat_read(STAT_QLINK_RECOVERED, recovered);
  if (lost != 1 || recovered != 0)
    tb_error($sformatf(
             "queue link counters: lost %0d, recovered %0d, expected 1 and 0", lost, recovered));

  // Traffic goes on through the cut queue, then every cell and descriptor
  // is free again
  reg_write(REG_AUDIT_CFG, 32'h1);
  unicast_sweep(300);
endtask

// Nine cuts of one queue, each placed as soon as the queue holds three
// copies again, so the sweep has read only a small part of the tags between
// the first cut and the last. Every copy behind every cut must come back.
localparam int QLINK_CUTS = 9;
localparam int QLINK_EPOCHS = 8;

int unsigned qlink_cuts_done = 0;

task automatic qlink_flood(input int target, input logic [2:0] pcp);
  while (!traffic_stop) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == target || !active_ports[p] || tx_queue[p].size() > 4) continue;
      void'(send(
          make_frame(p, station_mac(target, rand_range(0, 3)), rand_range(60, 200), pcp), 1
      ));
    end
    #20;
  end
endtask

task automatic qlink_cut_repeat(input int target, input realtime give_up_ns);
  realtime start;
  int      queue;
  start = $realtime;
  queue = -1;
  while (qlink_cuts_done < QLINK_CUTS && $realtime - start < give_up_ns) begin
    @(posedge core_clk);
    #0.1;
    for (int c = 0; c < NUM_CLASSES && queue < 0; c++) begin
      if (u_hub.u_eqm.queue_count[target*NUM_CLASSES+c] >= 3) queue = target * NUM_CLASSES + c;
    end
    if (queue < 0) continue;
    if (u_hub.u_eqm.queue_count[queue] >= 3 && !u_hub.u_eqm.queue_busy[queue]) begin
      automatic int unsigned d = u_hub.u_eqm.queue_head[queue].desc;
      u_hub.u_eqm.u_link_ram.g_flops.mem[d][0] = ~u_hub.u_eqm.u_link_ram.g_flops.mem[d][0];
      u_hub.u_eqm.u_link_ram.g_flops.mem[d][5] = ~u_hub.u_eqm.u_link_ram.g_flops.mem[d][5];
      u_hub.u_eqm.u_copy_ram.g_flops.mem[d][2] = ~u_hub.u_eqm.u_copy_ram.g_flops.mem[d][2];
      u_hub.u_eqm.u_copy_ram.g_flops.mem[d][9] = ~u_hub.u_eqm.u_copy_ram.g_flops.mem[d][9];
      while (!u_hub.u_eqm.queue_cut[queue] && $realtime - start < give_up_ns) @(posedge core_clk);
      if (!u_hub.u_eqm.queue_cut[queue]) break;
      qlink_cuts_done++;
      $display("%t queue %0d cut %0d, sweep at tag %0d with %0d left", $realtime, queue,
               qlink_cuts_done, u_hub.u_eqm.u_tag.sweep_addr_q, u_hub.u_eqm.u_tag.sweep_left_q);
      @(posedge core_clk);
    end
  end
endtask

task automatic test_qlink_cuts();
  int                     target;
  int unsigned            first_sweep_cuts;
  longint unsigned        lost;
  realtime                waited;
  realtime                start;
  logic            [31:0] status;

  allowed_errors = 32'h1 << ERR_QLINK_ECC;
  learn_stations();
  target = UPLINK_PORT_BASE;

  // Every copy to the target may be lost behind a cut, so the flood sends
  // optional copies
  board.make_egress_optional(target);
  audit_off_idle(waited);

  // Cuts counted until the sweep of the first one ends
  first_sweep_cuts = 0;
  fork
    qlink_flood(target, 3'd0);
    begin
      qlink_cut_repeat(target, 1_500_000);
      traffic_stop = 1;
    end
    begin
      wait (qlink_cuts_done != 0);
      @(posedge core_clk);
      while (u_hub.u_eqm.u_tag.sweep_left_q != '0 && !traffic_stop) @(posedge core_clk);
      first_sweep_cuts = qlink_cuts_done;
    end
  join
  traffic_stop = 0;
  if (first_sweep_cuts == 0) first_sweep_cuts = qlink_cuts_done;
  $display("queue cuts: %0d, %0d of them before the first sweep ended", qlink_cuts_done,
           first_sweep_cuts);
  if (qlink_cuts_done < QLINK_CUTS)
    tb_error($sformatf("only %0d of %0d cuts placed", qlink_cuts_done, QLINK_CUTS));

  // The epochs ran out during the first sweep, so without the hold a copy
  // behind the first cut would look current again
  if (first_sweep_cuts < QLINK_EPOCHS - 1)
    tb_error($sformatf(
             "%0d cuts during the first sweep, at least %0d needed to use every epoch",
             first_sweep_cuts,
             QLINK_EPOCHS - 1
             ));

  // Sweep ends, with every cut counted
  start = $realtime;
  do begin
    #2000;
    reg_read(REG_STATUS, status);
  end while (audit_busy_bit(
      status
  ) && $realtime - start < 400_000);
  if (audit_busy_bit(status)) tb_error("queue sweep still running 400 us after the last cut");
  stat_read(STAT_QLINK_LOST, lost);
  if (lost != longint'(qlink_cuts_done))
    tb_error($sformatf("queue link lost counter %0d, expected %0d", lost, qlink_cuts_done));

  // With the leak audit back on, traffic through the cut queue, then every
  // cell and descriptor is free again
  reg_write(REG_AUDIT_CFG, 32'h1);
  unicast_sweep(300);
endtask

task automatic run_buffer_test(input string name, output bit found);
  found = 1;
  case (name)
    "audit_busy": test_audit_busy();
    "qlink_double": test_qlink_double();
    "qlink_cuts": test_qlink_cuts();
    default: found = 0;
  endcase
endtask
