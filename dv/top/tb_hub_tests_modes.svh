// Express and preemptable classes set per egress link

// Even links send classes 5 and 7 express, odd links 6 and 7, so a class 5
// or 6 frame between an even and an odd link changes its mode on the way
localparam logic [7:0] MODES_EVEN_EXPRESS = 8'hA0;
localparam logic [7:0] MODES_ODD_EXPRESS = 8'hC0;

task automatic test_class_modes();
  tb_frame     frames      [$];
  int          targets     [$];
  int unsigned to_preempt;
  int unsigned to_express;
  int unsigned express_out;
  int unsigned lost;

  for (int p = 0; p < NUM_LINKS; p++)
    set_class_mode(p, p % 2 ? MODES_ODD_EXPRESS : MODES_EVEN_EXPRESS, 8'h00);
  set_class_mode(UPLINK_PORT_BASE, 8'h20, 8'h00);
  set_class_mode(UPLINK_PORT_BASE + 1, 8'h40, 8'h00);
  set_class_mode(HOST_PORT, 8'h00, 8'h00);
  learn_stations();

  // Every ordered pair of links in classes 4 to 7, and the uplinks and the
  // host to every link, all offered at once so long preemptable copies meet
  // express ones at each egress link
  for (int round = 0; round < 3; round++) begin
    for (int from = 0; from < NUM_PORTS; from ++) begin
      for (int to = 0; to < NUM_LINKS; to++) begin
        if (to == from) continue;
        for (int c = 4; c < NUM_CLASSES; c++) begin
          tb_frame frame;
          frame = make_frame(
              from,
              station_mac(
                  to, c % 4
              ),
              rand_pct(
                  50
              ) ? rand_range(
                  600, 1518
              ) : rand_range(
                  60, 200
              ),
              3'(c)
          );
          void'(send(frame));
          frames.push_back(frame);
          targets.push_back(to);
        end
      end
    end
    drain();
  end

  // Each copy's mode is checked by the scoreboard against its egress link.
  // Here we count the copies whose mode differs from the ingress link.
  to_preempt = 0;
  to_express = 0;
  express_out = 0;
  lost = 0;
  foreach (frames[i]) begin
    int from;
    int tclass;
    bit mode_in;
    bit mode_out;
    from   = frames[i].in_port;
    tclass = frames[i].tclass;
    if (!egress_start.exists({32'(targets[i]), frames[i].id})) begin
      lost++;
      continue;
    end
    mode_out = model.express_classes[targets[i]][tclass];
    if (mode_out) express_out++;
    if (from >= NUM_LINKS) continue;
    mode_in = model.express_classes[from][tclass];
    if (mode_in && !mode_out) to_preempt++;
    if (!mode_in && mode_out) to_express++;
  end
  $display(
      "class modes: %0d copies, %0d express, %0d express in and preemptable out, %0d the other way, %0d cuts, %0d lost",
      frames.size(), express_out, to_preempt, to_express, sum(link_cuts_seen), lost);
  if (lost != 0) tb_error($sformatf("class modes: %0d copies lost", lost));
  if (to_preempt == 0 || to_express == 0)
    tb_error("class modes: no copy changed its mode in one of the two directions");
  if (sum(link_cuts_seen) == 0) tb_error("class modes: no preemption cut was seen on the links");
endtask

task automatic run_modes_test(input string name, output bit found);
  found = 1;
  case (name)
    "class_modes": test_class_modes();
    default: found = 0;
  endcase
endtask
