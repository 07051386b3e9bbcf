// Unit testbench of ptl_fdb against a reference table model
module tb;
  import ptl_pkg::*;

  localparam int unsigned TICK = 20000;
  localparam int unsigned SETS = 1024;
  localparam logic [15:0] FDB_WIN = 16'h1000;
  localparam logic [15:0] VLAN_WIN = 16'h1040;
  localparam int unsigned OP_READ = 0;
  localparam int unsigned OP_WRITE = 1;
  localparam int unsigned OP_INSERT = 2;
  localparam int unsigned OP_DELETE = 3;
  localparam int unsigned OP_FLUSH = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  logic parser_fdb_valid;
  ctx_t parser_fdb_ctx;
  port_t parser_fdb_port;
  parse_t parser_fdb_parse;
  logic fdb_parser_ready;
  logic fdb_ingress_lookup_valid;
  lookup_rsp_t fdb_ingress_lookup;
  logic admit_fdb_learn_valid;
  learn_t admit_fdb_learn;
  logic fdb_admit_learn_ready;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic [15:0] cfg_age_period;
  logic fdb_init_done;
  logic fdb_learn_drop_queue;
  logic fdb_learn_drop_set;
  logic fdb_parity_error;

  ptl_fdb #(
      .TICK_CYCLES(TICK)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .parser_fdb_valid        (parser_fdb_valid),
      .parser_fdb_ctx          (parser_fdb_ctx),
      .parser_fdb_port         (parser_fdb_port),
      .parser_fdb_parse        (parser_fdb_parse),
      .fdb_parser_ready        (fdb_parser_ready),
      .fdb_ingress_lookup_valid(fdb_ingress_lookup_valid),
      .fdb_ingress_lookup      (fdb_ingress_lookup),
      .admit_fdb_learn_valid   (admit_fdb_learn_valid),
      .admit_fdb_learn         (admit_fdb_learn),
      .fdb_admit_learn_ready   (fdb_admit_learn_ready),
      .reg_req                 (reg_req),
      .reg_rsp                 (reg_rsp),
      .cfg_age_period          (cfg_age_period),
      .fdb_init_done           (fdb_init_done),
      .fdb_learn_drop_queue    (fdb_learn_drop_queue),
      .fdb_learn_drop_set      (fdb_learn_drop_set),
      .fdb_parity_error        (fdb_parity_error)
  );

  // Reference table
  typedef struct {
    bit valid;
    bit is_static;
    bit multicast;
    int age;
    mac_t mac;
    vid_t vid;
    port_mask_t mask;
    bit stream_valid;
    stream_t stream;
  } ref_entry_t;

  ref_entry_t table_model[SETS][FDB_WAYS];
  port_mask_t vlan_model[NUM_VLANS];
  int errors;
  int drops_queue;
  int drops_set;
  int parity_events;
  lookup_rsp_t expect_q[$];
  int lookups_checked;
  int static_set;

  // Bitwise CRC-16/CCITT-FALSE, checked against binascii.crc_hqx below
  function automatic int unsigned model_hash(input mac_t mac, input vid_t vid);
    byte unsigned key[8];
    logic [15:0] crc;
    for (int i = 0; i < 6; i++) key[i] = mac[8*(5-i)+:8];
    key[6] = {4'h0, vid[11:8]};
    key[7] = vid[7:0];
    crc = 16'hFFFF;
    foreach (key[i]) begin
      crc = crc ^ {key[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return int'(crc[9:0]);
  endfunction

  function automatic lookup_rsp_t model_lookup(input ctx_t ctx, input port_t port,
                                               input parse_t parse);
    lookup_rsp_t rsp;
    int set;
    port_mask_t members;
    rsp = '0;
    rsp.ctx = ctx;
    rsp.parse = parse;
    set = model_hash(parse.da, parse.vid);
    members = vlan_model[parse.vid];
    rsp.fdb.dest_mask = members;
    rsp.fdb.flood = 1'b1;
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (table_model[set][w].valid && table_model[set][w].mac == parse.da &&
          table_model[set][w].vid == parse.vid) begin
        rsp.fdb.hit = 1'b1;
        rsp.fdb.flood = 1'b0;
        rsp.fdb.dest_mask = table_model[set][w].mask & members;
        rsp.fdb.stream_valid = table_model[set][w].stream_valid;
        rsp.fdb.stream = table_model[set][w].stream;
      end
    end
    rsp.fdb.dest_mask &= ~(port_mask_t'(1) << port);
    rsp.fdb.vlan_member = members[port];
    return rsp;
  endfunction

  task automatic model_learn(input mac_t sa, input vid_t vid, input port_t port);
    int set;
    int way;
    int oldest;
    ref_entry_t entry;
    if (sa[40]) return;
    set = model_hash(sa, vid);
    entry = '{
        valid: 1,
        is_static: 0,
        multicast: 0,
        age: 0,
        mac: sa,
        vid: vid,
        mask: port_mask_t'(1) << port,
        stream_valid: 0,
        stream: 0
    };
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (table_model[set][w].valid && table_model[set][w].mac == sa &&
          table_model[set][w].vid == vid) begin
        if (!table_model[set][w].is_static) table_model[set][w] = entry;
        return;
      end
    end
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (!table_model[set][w].valid) begin
        table_model[set][w] = entry;
        return;
      end
    end
    oldest = -1;
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (!table_model[set][w].is_static &&
          (oldest < 0 || table_model[set][w].age > table_model[set][oldest].age)) begin
        oldest = w;
      end
    end
    if (oldest < 0) drops_set++;
    else table_model[set][oldest] = entry;
  endtask

  // Register bus
  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err,
                            input logic [3:0] wstrb = 4'hF);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: wstrb};
    @(negedge clk);
    reg_req.valid = 1'b0;
    for (int n = 0; n < 100; n++) begin
      if (reg_rsp.ack) break;
      @(negedge clk);
    end
    if (!reg_rsp.ack) begin
      $error("no answer at 0x%04x", addr);
      errors++;
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, addr, wdata, rdata, err);
    if (err) begin
      $error("write to 0x%04x refused", addr);
      errors++;
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    reg_access(1'b0, addr, '0, rdata, err);
    if (err) begin
      $error("read of 0x%04x refused", addr);
      errors++;
    end
  endtask

  // Window command, returns WSTATUS after busy clears
  task automatic window_cmd(input logic [15:0] base, input int op, input int index,
                            output logic [31:0] status);
    reg_write(base, {12'h0, 4'(op), 16'(index)});
    for (int n = 0; n < 20000; n++) begin
      reg_read(base + 16'h04, status);
      if (!status[0]) return;
    end
    $error("window 0x%04x stays busy", base);
    errors++;
  endtask

  task automatic set_data(input logic [15:0] base, input ref_entry_t entry);
    reg_write(base + 16'h10, entry.mac[31:0]);
    reg_write(base + 16'h14, {4'h0, entry.vid, entry.mac[47:32]});
    reg_write(base + 16'h18, {
              1'b0,
              entry.multicast,
              entry.is_static,
              entry.valid,
              1'b0,
              entry.stream_valid,
              entry.stream,
              5'h0,
              entry.mask
              });
  endtask

  task automatic fdb_insert(input ref_entry_t entry, input logic expect_error);
    logic [31:0] status;
    int set;
    int way;
    set_data(FDB_WIN, entry);
    window_cmd(FDB_WIN, OP_INSERT, 0, status);
    set = model_hash(entry.mac, entry.vid);
    way = -1;
    for (int w = 0; w < FDB_WAYS && way < 0; w++) begin
      if (table_model[set][w].valid && table_model[set][w].mac == entry.mac &&
          table_model[set][w].vid == entry.vid)
        way = w;
    end
    for (int w = 0; w < FDB_WAYS && way < 0; w++) if (!table_model[set][w].valid) way = w;
    if ((way < 0) != expect_error || status[1] != expect_error) begin
      $error("insert status %08x, model way %0d", status, way);
      errors++;
    end
    if (way >= 0) begin
      if (status[17:16] != 2'(way)) begin
        $error("insert chose way %0d, model %0d", status[17:16], way);
        errors++;
      end
      table_model[set][way] = entry;
      table_model[set][way].valid = 1;
      table_model[set][way].age = 0;
    end
  endtask

  task automatic fdb_delete(input mac_t mac, input vid_t vid, input logic expect_error);
    logic [31:0] status;
    ref_entry_t key;
    int set;
    key = '{default: 0};
    key.mac = mac;
    key.vid = vid;
    set_data(FDB_WIN, key);
    window_cmd(FDB_WIN, OP_DELETE, 0, status);
    if (status[1] != expect_error) begin
      $error("delete status %08x", status);
      errors++;
    end
    set = model_hash(mac, vid);
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (table_model[set][w].valid && table_model[set][w].mac == mac &&
          table_model[set][w].vid == vid) begin
        table_model[set][w].valid = 0;
      end
    end
  endtask

  // Read one entry through the window and compare it with the model
  task automatic check_entry(input int set, input int way);
    logic [31:0] status;
    logic [31:0] d0;
    logic [31:0] d1;
    logic [31:0] d2;
    ref_entry_t m;
    window_cmd(FDB_WIN, OP_READ, set * FDB_WAYS + way, status);
    reg_read(FDB_WIN + 16'h10, d0);
    reg_read(FDB_WIN + 16'h14, d1);
    reg_read(FDB_WIN + 16'h18, d2);
    m = table_model[set][way];
    if (d2[28] != m.valid || status[1] ||
        (m.valid && (d0 != m.mac[31:0] || d1[15:0] != m.mac[47:32] || d1[27:16] != m.vid ||
                     d2[10:0] != m.mask || d2[29] != m.is_static || d2[30] != m.multicast ||
                     d2[26] != m.stream_valid || d2[25:16] != m.stream))) begin
      $error("entry %0d.%0d reads %08x %08x %08x, model valid %0d mac %012x", set, way, d0, d1, d2,
             m.valid, m.mac);
      errors++;
    end
  endtask

  task automatic check_sets(input int sets[$]);
    foreach (sets[i]) for (int w = 0; w < FDB_WAYS; w++) check_entry(sets[i], w);
  endtask

  // Lookups
  task automatic lookup(input port_t port, input mac_t da, input vid_t vid);
    parse_t parse;
    parse = '0;
    parse.da = da;
    parse.sa = {$urandom, $urandom};
    parse.vid = vid;
    parse.ethertype = 16'h0800;
    parse.tclass = class_t'($urandom);
    @(negedge clk);
    parser_fdb_valid = 1'b1;
    parser_fdb_ctx   = ctx_t'($urandom_range(NUM_CTX - 1));
    parser_fdb_port  = port;
    parser_fdb_parse = parse;
    expect_q.push_back(model_lookup(parser_fdb_ctx, port, parse));
    @(negedge clk);
    parser_fdb_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && fdb_ingress_lookup_valid) begin
      if (expect_q.size() == 0) begin
        $error("lookup result with none expected");
        errors++;
      end else begin
        lookup_rsp_t want;
        want = expect_q.pop_front();
        lookups_checked++;
        if (fdb_ingress_lookup != want) begin
          $error(
              "lookup da %012x vid %0d: dest %03x hit %0d flood %0d member %0d, want %03x %0d %0d %0d",
              want.parse.da, want.parse.vid, fdb_ingress_lookup.fdb.dest_mask,
              fdb_ingress_lookup.fdb.hit, fdb_ingress_lookup.fdb.flood,
              fdb_ingress_lookup.fdb.vlan_member, want.fdb.dest_mask, want.fdb.hit, want.fdb.flood,
              want.fdb.vlan_member);
          errors++;
        end
      end
    end
    if (rst_n && fdb_learn_drop_queue) drops_queue++;
    if (rst_n && fdb_parity_error) parity_events++;
  end

  task automatic learn(input mac_t sa, input vid_t vid, input port_t port);
    @(negedge clk);
    admit_fdb_learn_valid = 1'b1;
    admit_fdb_learn = '{sa: sa, vid: vid, port: port};
    @(negedge clk);
    admit_fdb_learn_valid = 1'b0;
    model_learn(sa, vid, port);
  endtask

  task automatic settle();
    repeat (200) @(posedge clk);
    if (expect_q.size() != 0) begin
      $error("%0d lookups unanswered", expect_q.size());
      errors++;
      expect_q.delete();
    end
  endtask

  // Unicast addresses that all fall in one set
  function automatic void colliding(input int set, input vid_t vid, input int count,
                                    ref mac_t macs[$]);
    macs.delete();
    while (macs.size() < count) begin
      mac_t mac;
      mac = {$urandom, $urandom};
      mac[40] = 1'b0;
      if (model_hash(mac, vid) == set) macs.push_back(mac);
    end
  endfunction

  // Tests
  task automatic test_hash();
    // Values from Python binascii.crc_hqx(mac + vid.to_bytes(2, 'big'), 0xFFFF) & 0x3FF
    if (model_hash(
            48'h0180C2000000, 12'd1
        ) != 'h45 || model_hash(
            48'h020000000001, 12'd100
        ) != 'h18a || model_hash(
            48'hA1B2C3D4E5F6, 12'd4095
        ) != 'h334 || model_hash(
            48'hFFFFFFFFFFFF, 12'd0
        ) != 'h2d0) begin
      $error("reference hash disagrees with binascii.crc_hqx");
      errors++;
    end
  endtask

  task automatic test_init_flood();
    logic [31:0] status;
    logic [31:0] data;
    for (int i = 0; i < 8; i++) begin
      int vid;
      vid = (i == 7) ? 4095 : $urandom_range(4095);
      window_cmd(VLAN_WIN, OP_READ, vid, status);
      reg_read(VLAN_WIN + 16'h10, data);
      if (data != 32'h7FF || status[2:1] != 0) begin
        $error("VLAN %0d after init reads %08x status %08x", vid, data, status);
        errors++;
      end
    end
    check_sets('{0, 1, 512, 1023});
    for (int i = 0; i < 50; i++) begin
      lookup(port_t'($urandom_range(NUM_PORTS - 1)), {$urandom, $urandom}, vid_t'($urandom));
    end
    lookup(4'd3, '1, 12'd1);
    settle();
  endtask

  task automatic test_static_multicast();
    ref_entry_t entry;
    logic [31:0] status;
    entry = '{
        valid: 1,
        is_static: 1,
        multicast: 0,
        age: 0,
        mac: 48'h020000000010,
        vid: 12'd10,
        mask: 11'h004,
        stream_valid: 1,
        stream: 10'd77
    };
    fdb_insert(entry, 1'b0);
    entry = '{
        valid: 1,
        is_static: 1,
        multicast: 1,
        age: 0,
        mac: 48'h01005E000001,
        vid: 12'd10,
        mask: 11'h4F0,
        stream_valid: 0,
        stream: 10'd0
    };
    fdb_insert(entry, 1'b0);
    // A static broadcast entry narrows the broadcast domain
    entry = '{
        valid: 1,
        is_static: 1,
        multicast: 1,
        age: 0,
        mac: '1,
        vid: 12'd20,
        mask: 11'h30F,
        stream_valid: 0,
        stream: 10'd0
    };
    fdb_insert(entry, 1'b0);
    // Restricted VLAN 10
    reg_write(VLAN_WIN + 16'h10, 32'h0000_04F5);
    window_cmd(VLAN_WIN, OP_WRITE, 10, status);
    vlan_model[10] = 11'h4F5;
    window_cmd(VLAN_WIN, OP_WRITE, 4096, status);
    if (!status[1]) begin
      $error("VLAN index 4096 accepted");
      errors++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      lookup(port_t'(p), 48'h020000000010, 12'd10);
      lookup(port_t'(p), 48'h01005E000001, 12'd10);
      lookup(port_t'(p), 48'h01005E000002, 12'd10);
      lookup(port_t'(p), '1, 12'd20);
      lookup(port_t'(p), '1, 12'd21);
      lookup(port_t'(p), 48'h020000000010, 12'd11);
    end
    settle();
    check_sets('{model_hash(48'h020000000010, 12'd10), model_hash(48'h01005E000001, 12'd10)});
  endtask

  function automatic int empty_set();
    for (int tries = 0; tries < 10000; tries++) begin
      int   set;
      logic used;
      set  = $urandom_range(SETS - 1);
      used = 1'b0;
      for (int w = 0; w < FDB_WAYS; w++) used |= table_model[set][w].valid;
      if (!used) return set;
    end
    return 0;
  endfunction

  task automatic test_learning();
    mac_t macs[$];
    int set;
    ref_entry_t entry;
    // Plain learning, a move, and a learn that may not touch a static entry
    for (int i = 0; i < 200; i++) begin
      learn({8'h02, 8'(i), 32'(i * 7919)}, vid_t'(i % 7), port_t'($urandom_range(NUM_PORTS - 1)));
      repeat ($urandom_range(8, 4)) @(posedge clk);
    end
    learn(48'h020000000010, 12'd10, 4'd7);
    learn({8'h02, 8'd5, 32'd39595}, 12'd5, 4'd1);
    learn({8'h02, 8'd5, 32'd39595}, 12'd5, 4'd9);
    learn(48'h010203040506, 12'd5, 4'd2);
    settle();
    for (int i = 0; i < 40; i++) begin
      lookup(port_t'($urandom_range(NUM_PORTS - 1)), {8'h02, 8'(i), 32'(i * 7919)}, vid_t'(i % 7));
    end
    lookup(4'd0, 48'h020000000010, 12'd10);
    lookup(4'd0, {8'h02, 8'd5, 32'd39595}, 12'd5);
    lookup(4'd0, 48'h010203040506, 12'd5);
    settle();

    // One learn every four cycles is the rate the engine sustains
    for (int i = 0; i < 100; i++) begin
      learn({8'h02, 8'hC0, 32'(i * 104729)}, 12'd2, port_t'(i % NUM_PORTS));
      repeat (3) @(posedge clk);
    end
    settle();
    if (drops_queue != 0) begin
      $error("%0d learns dropped at a rate the engine keeps up with", drops_queue);
      errors++;
    end

    // Five addresses in one set: the fifth takes the oldest dynamic way
    set = empty_set();
    colliding(set, 12'd3, 6, macs);
    for (int i = 0; i < 5; i++) learn(macs[i], 12'd3, port_t'(i));
    settle();
    check_sets('{set});
    foreach (macs[i]) lookup(4'd10, macs[i], 12'd3);
    settle();

    // A set full of static entries drops the learn
    set = empty_set();
    static_set = set;
    colliding(set, 12'd4, 5, macs);
    for (int i = 0; i < 4; i++) begin
      entry = '{
          valid: 1,
          is_static: 1,
          multicast: 0,
          age: 0,
          mac: macs[i],
          vid: 12'd4,
          mask: port_mask_t'(1) << i,
          stream_valid: 0,
          stream: 0
      };
      fdb_insert(entry, 1'b0);
    end
    entry.mac = macs[4];
    fdb_insert(entry, 1'b1);
    drops_set = 0;
    learn(macs[4], 12'd4, 4'd6);
    settle();
    check_sets('{set});
    if (drops_set != 1) begin
      $error("model expected a dropped learn");
      errors++;
    end
  endtask

  task automatic test_window_ops();
    ref_entry_t entry;
    logic [31:0] status;
    logic [31:0] data;
    logic err;
    int set;
    // Write by index replaces the whole entry
    entry = '{
        valid: 1,
        is_static: 0,
        multicast: 0,
        age: 0,
        mac: 48'h02AABBCCDDEE,
        vid: 12'd99,
        mask: 11'h100,
        stream_valid: 1,
        stream: 10'd5
    };
    set = model_hash(entry.mac, entry.vid);
    set_data(FDB_WIN, entry);
    window_cmd(FDB_WIN, OP_WRITE, set * FDB_WAYS + 3, status);
    table_model[set][3] = entry;
    check_entry(set, 3);
    lookup(4'd1, entry.mac, entry.vid);
    settle();
    fdb_delete(entry.mac, entry.vid, 1'b0);
    fdb_delete(entry.mac, entry.vid, 1'b1);
    lookup(4'd1, entry.mac, entry.vid);
    settle();
    // Bad index, bad operation, and a command while busy
    window_cmd(FDB_WIN, OP_READ, SETS * FDB_WAYS, status);
    if (!status[1]) begin
      $error("FDB index past the table accepted");
      errors++;
    end
    window_cmd(FDB_WIN, 7, 0, status);
    if (!status[1]) begin
      $error("FDB operation 7 accepted");
      errors++;
    end
    reg_write(FDB_WIN, {12'h0, 4'(OP_FLUSH), 16'h0});
    reg_write(FDB_WIN, {12'h0, 4'(OP_READ), 16'h0});
    reg_read(FDB_WIN + 16'h04, status);
    if (!status[1] || !status[0]) begin
      $error("command during a flush not refused, status %08x", status);
      errors++;
    end
    for (int n = 0; n < 10000 && status[0]; n++) reg_read(FDB_WIN + 16'h04, status);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < FDB_WAYS; w++) begin
        if (!table_model[s][w].is_static) table_model[s][w].valid = 0;
      end
    end
    check_sets('{static_set, model_hash(48'h020000000010, 12'd10)});
    // Byte strobes on a data register
    reg_write(FDB_WIN + 16'h10, 32'h1122_3344);
    reg_access(1'b1, FDB_WIN + 16'h10, 32'hAABB_CCDD, data, err, 4'b0101);
    reg_read(FDB_WIN + 16'h10, data);
    if (data != 32'h11BB_33DD) begin
      $error("byte strobes on DATA0 give %08x", data);
      errors++;
    end
    // An unknown offset answers with an error
    reg_access(1'b0, FDB_WIN + 16'h08, '0, data, err);
    if (!err) begin
      $error("unknown window offset answered without error");
      errors++;
    end
  endtask

  task automatic test_aging();
    mac_t keep;
    mac_t lose;
    keep = 48'h02000000AA01;
    lose = 48'h02000000AA02;
    learn(keep, 12'd1, 4'd2);
    learn(lose, 12'd1, 4'd3);
    settle();
    // Sweeps every TICK cycles; an entry goes on the third sweep after its
    // last learn, so between two and three periods
    cfg_age_period = 16'd1;
    for (int t = 0; t < 15; t++) begin
      repeat (TICK / 10) @(posedge clk);
      learn(keep, 12'd1, 4'd2);
    end
    settle();
    lookup(4'd0, lose, 12'd1);
    settle();
    for (int t = 0; t < 25; t++) begin
      repeat (TICK / 10) @(posedge clk);
      learn(keep, 12'd1, 4'd2);
    end
    settle();
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (table_model[model_hash(lose, 12'd1)][w].mac == lose) begin
        table_model[model_hash(lose, 12'd1)][w].valid = 0;
      end
    end
    lookup(4'd0, keep, 12'd1);
    lookup(4'd0, lose, 12'd1);
    lookup(4'd0, 48'h020000000010, 12'd10);
    settle();
    cfg_age_period = 16'd0;
  endtask

  task automatic test_throughput();
    // Lookups every cycle, while learns and a VLAN write wait for the port
    int checked_before;
    logic [31:0] vlan_status;
    drops_queue = 0;
    checked_before = lookups_checked;
    fork
      begin
        repeat (40) @(posedge clk);
        reg_write(VLAN_WIN + 16'h10, 32'h0000_0123);
        reg_write(VLAN_WIN, {12'h0, 4'(OP_WRITE), 16'd30});
        reg_write(VLAN_WIN, {12'h0, 4'(OP_WRITE), 16'd31});
        reg_read(VLAN_WIN + 16'h04, vlan_status);
        if (!vlan_status[0] || !vlan_status[1]) begin
          $error("VLAN command while busy not refused, status %08x", vlan_status);
          errors++;
        end
      end
    join_none
    @(negedge clk);
    for (int i = 0; i < 300; i++) begin
      parse_t parse;
      parse = '0;
      parse.da = (i % 3 == 0) ? 48'h020000000010 : {$urandom, $urandom};
      parse.vid = (i % 3 == 0) ? 12'd10 : vid_t'($urandom);
      parser_fdb_valid = 1'b1;
      parser_fdb_ctx = ctx_t'(i % NUM_CTX);
      parser_fdb_port = port_t'(i % NUM_PORTS);
      parser_fdb_parse = parse;
      admit_fdb_learn_valid = (i >= 100) && (i < 120);
      admit_fdb_learn = '{sa: {8'h02, 8'hEE, 32'(i)}, vid: 12'd9, port: 4'd1};
      expect_q.push_back(model_lookup(parser_fdb_ctx, parser_fdb_port, parse));
      @(negedge clk);
      if (!fdb_parser_ready) begin
        $error("lookup refused");
        errors++;
      end
    end
    parser_fdb_valid = 1'b0;
    admit_fdb_learn_valid = 1'b0;
    settle();
    vlan_model[30] = 11'h123;
    lookup(4'd4, 48'h02FFFFFFFFFF, 12'd30);
    lookup(4'd8, 48'h02FFFFFFFFFF, 12'd30);
    settle();
    if (lookups_checked - checked_before != 302) begin
      $error("%0d of 302 lookups answered", lookups_checked - checked_before);
      errors++;
    end
    // The queue holds eight and the engine one more
    if (drops_queue < 11 || drops_queue > 12) begin
      $error("%0d learns dropped, expected 11 or 12", drops_queue);
      errors++;
    end
    for (int i = 100; i < 120; i++) begin
      if (i - 100 < 20 - drops_queue) model_learn({8'h02, 8'hEE, 32'(i)}, 12'd9, 4'd1);
    end
    check_sets('{model_hash({8'h02, 8'hEE, 32'd100}, 12'd9)});
  endtask

  task automatic test_parity();
    int set;
    int way;
    logic [31:0] status;
    set = model_hash(48'h020000000010, 12'd10);
    way = -1;
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (table_model[set][w].valid && table_model[set][w].mac == 48'h020000000010) way = w;
    end
    if (way < 0) begin
      $error("static entry missing from the model");
      errors++;
      return;
    end
    parity_events = 0;
    // Flip one stored bit of that way
    dut.u_fdb_ram.g_flops.mem[set][88*way+20] = !dut.u_fdb_ram.g_flops.mem[set][88*way+20];
    window_cmd(FDB_WIN, OP_READ, set * FDB_WAYS + way, status);
    if (!status[2]) begin
      $error("parity error not reported by the window read");
      errors++;
    end
    reg_read(FDB_WIN + 16'h1C, status);
    if (status != 0) begin
      $error("age of a static entry reads %0d", status);
      errors++;
    end
    table_model[set][way].valid = 0;
    lookup(4'd0, 48'h020000000010, 12'd10);
    settle();
    if (parity_events == 0) begin
      $error("parity error not signalled");
      errors++;
    end
    // The next aging sweep clears the damaged way
    parity_events  = 0;
    cfg_age_period = 16'd1;
    repeat (2 * TICK) @(posedge clk);
    cfg_age_period = 16'd0;
    if (parity_events != 1) begin
      $error("aging sweep met %0d damaged ways, expected 1", parity_events);
      errors++;
    end
    window_cmd(FDB_WIN, OP_READ, set * FDB_WAYS + way, status);
    reg_read(FDB_WIN + 16'h18, status);
    if (status[28]) begin
      $error("damaged way still valid after the sweep");
      errors++;
    end
  endtask

  string test_name;

  initial begin
    errors = 0;
    drops_queue = 0;
    drops_set = 0;
    parity_events = 0;
    lookups_checked = 0;
    static_set = 0;
    for (int s = 0; s < SETS; s++)
    for (int w = 0; w < FDB_WAYS; w++) table_model[s][w] = '{default: 0};
    for (int v = 0; v < NUM_VLANS; v++) vlan_model[v] = '1;
    parser_fdb_valid = 1'b0;
    parser_fdb_ctx = '0;
    parser_fdb_port = '0;
    parser_fdb_parse = '0;
    admit_fdb_learn_valid = 1'b0;
    admit_fdb_learn = '0;
    reg_req = '0;
    cfg_age_period = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    // A request during the init sweep is answered once the tables are ready
    begin
      logic [31:0] data;
      reg_read(VLAN_WIN + 16'h10, data);
    end
    wait (fdb_init_done);
    repeat (5) @(posedge clk);

    test_hash();
    test_init_flood();
    test_static_multicast();
    if (test_name == "all" || test_name == "learning") test_learning();
    if (test_name == "all" || test_name == "window") test_window_ops();
    if (test_name == "all" || test_name == "aging") test_aging();
    if (test_name == "all" || test_name == "throughput") test_throughput();
    if (test_name == "all" || test_name == "parity") test_parity();

    $display("%0d lookups checked", lookups_checked);
    if (errors == 0) $display("PASS fdb_%s", test_name);
    else $fatal(1, "FAIL fdb_%s with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "timeout");
  end

endmodule
