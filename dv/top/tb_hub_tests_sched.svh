// Scheduling, gating and saturation

// Start of each frame of one class on a port if its frames were sent back
// to back in their windows, each started only where it ends before the
// window closes. A frame is ready 2 us after its last ingress byte.
function automatic void ideal_window_starts(input int port, input tb_frame frames[$],
                                            input real first_open, input real window_ns,
                                            input real cycle_ns, output real starts[$]);
  real at;
  at = first_open;
  starts.delete();
  foreach (frames[k]) begin
    real length_ns;
    real ready;
    real open;
    length_ns = projected_ns(port, frames[k].data.size());
    ready = frames[k].t_last - core_release + 2000.0;
    if (ready > at) at = ready;
    forever begin
      open = first_open + cycle_ns * $floor((at - first_open) / cycle_ns);
      if (at >= open && at + length_ns <= open + window_ns) break;
      at = open + cycle_ns;
    end
    starts.push_back(at);
    at += length_ns;
  end
endfunction

// Two preemptable hold classes of one endpoint port, each backlogged, with
// gate windows that take turns. Each class must send at least 99% of what
// its own windows allow.
task automatic test_putback_windows();
  localparam int unsigned WINDOW_NS = 10_000;
  localparam int unsigned CYCLE_NS = 2 * WINDOW_NS;
  localparam int PORT = 3;
  logic        [31:0] data;
  logic        [31:0] now_ns;
  int                 bank;
  int unsigned        count;
  tb_frame            frames [2] [$];
  real                ideal  [$];

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h3F);
  learn_stations();

  // Class 0 open in the first half of each cycle and class 1 in the second
  reg_read(gcl_reg(PORT, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  reg_write(WIN_GCL + WIN_DATA0, 32'h0000_00FD);
  reg_write(WIN_GCL + WIN_DATA0 + 4, WINDOW_NS);
  window_command(WIN_GCL, OP_WRITE, (PORT << 9) | (bank << 8) | 0);
  reg_write(WIN_GCL + WIN_DATA0, 32'h0000_00FE);
  reg_write(WIN_GCL + WIN_DATA0 + 4, WINDOW_NS);
  window_command(WIN_GCL, OP_WRITE, (PORT << 9) | (bank << 8) | 1);
  reg_write(gcl_reg(PORT, GCL_ADMIN_LEN), 2);
  reg_write(gcl_reg(PORT, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(PORT, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(PORT, GCL_ADMIN_CYCLE), CYCLE_NS);
  reg_write(gcl_reg(PORT, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(PORT, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(PORT, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(PORT, GCL_CTRL), 32'h3);
  do reg_read(gcl_reg(PORT, GCL_CTRL), data); while (data[1]);

  // Both classes from the host, which holds rather than drops
  count = test_frames * 4;
  for (int n = 0; n < 2 * count; n++) begin
    tb_frame frame;
    frame = make_frame(HOST_PORT, station_mac(PORT, n % 4), rand_range(60, 300), 3'(n % 2));
    frames[n%2].push_back(frame);
    void'(send(frame));
  end
  drain();

  for (int c = 0; c < 2; c++) begin
    real first_open;
    real horizon;
    real allowed;
    real sent;
    first_open = frames[c][0].t_last - core_release + 2000.0 - c * WINDOW_NS;
    first_open = c * WINDOW_NS + CYCLE_NS * $floor(first_open / CYCLE_NS);
    ideal_window_starts(PORT, frames[c], first_open, WINDOW_NS, CYCLE_NS, ideal);

    // Up to the start of the last frame, while the class is backlogged
    horizon = ideal[$];
    allowed = 0;
    sent = 0;
    for (int k = 0; k < frames[c].size(); k++) begin
      real length_ns;
      real start;
      length_ns = projected_ns(PORT, frames[c][k].data.size());
      if (ideal[k] < horizon) allowed += length_ns;
      if (!egress_start.exists({32'(PORT), frames[c][k].id})) begin
        tb_error($sformatf("windows: class %0d frame %0d never left port %0d", c, k, PORT));
        continue;
      end
      start = egress_start[{32'(PORT), frames[c][k].id}] - core_release;
      if (start < horizon) sent += start + length_ns > horizon ? horizon - start : length_ns;
    end
    $display("windows: class %0d sent %0.1f us of %0.1f us its windows allow (%0.2f%%), %0d frames",
             c, sent / 1000.0, allowed / 1000.0, allowed > 0 ? 100.0 * sent / allowed : 0.0,
             frames[c].size());
    if (allowed == 0) tb_error($sformatf("windows: class %0d had nothing to send", c));
    else if (sent < 0.99 * allowed)
      tb_error(
          $sformatf(
          "windows: class %0d sent %0.2f%% of what its windows allow", c, 100.0 * sent / allowed));
  end
endtask

task automatic run_sched_test(input string name, output bit found);
  found = 1;
  case (name)
    "putback_windows": test_putback_windows();
    default: found = 0;
  endcase
endtask
