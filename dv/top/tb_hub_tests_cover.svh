// Cover points and port events

// Link-up counts of one link, against the re-syncs its far end saw
task automatic check_link_ups(input int link, input longint unsigned ups_before,
                              input int unsigned resyncs_before, input string what);
  longint unsigned after;
  int unsigned     resyncs;
  stat_read(stat_index(link, STAT_LINK_UPS), after);
  resyncs = link_resyncs[link] - resyncs_before;
  $display("port_events: %s, link %0d counts %0d link-up events, far end saw %0d re-syncs", what,
           link, after - ups_before, resyncs);
  if (resyncs == 0) tb_error($sformatf("port_events: %s, link %0d never re-synced", what, link));
  if (after - ups_before != longint'(resyncs))
    tb_error($sformatf(
             "port_events: %s, link %0d counts %0d link-up events for %0d re-syncs",
             what,
             link,
             after - ups_before,
             resyncs
             ));
endtask

task automatic outage(input int link, input int unsigned down_ns);
  link_pcs_up[link] = 0;
  #(down_ns);
endtask

task automatic test_port_events();
  localparam int unsigned LONG_HOLDOFF_US = 40;
  int                     link;
  logic            [31:0] status;
  longint unsigned        ups;
  int unsigned            resyncs;
  required_errors = 32'(1 << ERR_PORT_DOWN);
  link_expect_resync = 1;
  link = rand_range(0, NUM_LINKS - 1);
  learn_stations();

  // A hold-off of zero flushes the port as soon as it is down
  reg_write(port_reg(link, PORT_HOLDOFF), 0);
  stat_read(stat_index(link, STAT_LINK_UPS), ups);
  resyncs = link_resyncs[link];
  board.make_egress_optional(link);
  outage(link, 3000);
  reg_read(port_reg(link, PORT_STATUS), status);
  if (status[0] || !status[6])
    tb_error($sformatf("port_events: link %0d PORT_STATUS %08x 3 us into an outage, hold-off 0",
                       link, status));
  link_pcs_up[link] = 1;
  wait_ports_up();
  #5000;
  reg_read(port_reg(link, PORT_STATUS), status);
  if (!status[0] || status[6])
    tb_error($sformatf("port_events: link %0d PORT_STATUS %08x back up after an outage", link,
                       status));
  check_link_ups(link, ups, resyncs, "hold-off 0");

  // An outage shorter than the hold-off leaves the queues alone
  reg_write(port_reg(link, PORT_HOLDOFF), LONG_HOLDOFF_US);
  stat_read(stat_index(link, STAT_LINK_UPS), ups);
  resyncs = link_resyncs[link];
  for (int n = 0; n < 3; n++) begin
    outage(link, LONG_HOLDOFF_US * 1000 / 4);
    reg_read(port_reg(link, PORT_STATUS), status);
    if (status[0] || status[6])
      tb_error($sformatf(
               "port_events: link %0d PORT_STATUS %08x %0d us into an outage, hold-off %0d us",
               link,
               status,
               LONG_HOLDOFF_US / 4,
               LONG_HOLDOFF_US
               ));
    link_pcs_up[link] = 1;
    wait_ports_up();
    #5000;
  end
  check_link_ups(link, ups, resyncs, "short outages");

  // The port carries traffic again
  for (int n = 0; n < 8; n++)
    void'(send(make_frame(random_port(link), station_mac(link, n % 4), rand_range(60, 1518), 3'd1)));
  drain();
endtask

task automatic run_cover_test(input string name, output bit found);
  found = 1;
  case (name)
    "port_events": test_port_events();
    default: found = 0;
  endcase
endtask
