// Per-stream filter and two-rate meters. A frame reads its stream's filter
// entry, is checked for block, gate and maximum SDU, and then, if metered,
// reads its meter, refills both buckets for the microseconds since the last
// charge and pays from the committed or the excess bucket. Meter updates go
// through a small write buffer that a later read of the same meter bypasses.
module ptl_psfp
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
#(
    parameter int unsigned STREAMS   = NUM_STREAMS,
    parameter int unsigned METERS    = NUM_METERS,
    parameter int unsigned US_CYCLES = 320,
    parameter int unsigned WB_DEPTH  = 4,
    parameter int unsigned OUT_DEPTH = 8,
    parameter int unsigned COUNT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input port_cfg_t [NUM_PORTS-1:0] cfg_psfp_port,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input  logic    ingress_psfp_commit_valid,
    input  commit_t ingress_psfp_commit,
    output logic    psfp_ingress_commit_ready,

    output logic         psfp_frer_commit_valid,
    output commit_t      psfp_frer_commit,
    output stream_side_t psfp_frer_side,
    input  logic         frer_psfp_commit_ready,

    output logic        psfp_count_valid,
    output psfp_count_t psfp_count,
    input  logic        count_psfp_ready,

    output logic psfp_init_done
);

  localparam int unsigned FILTER_ADDR_W = $unsigned($clog2(STREAMS));
  localparam int unsigned METER_ADDR_W = $unsigned($clog2(METERS));
  localparam int unsigned INIT_COUNT = (STREAMS > METERS) ? STREAMS : METERS;
  localparam int unsigned INIT_W = $unsigned($clog2(INIT_COUNT + 1));
  localparam int unsigned PRESCALE_W = $unsigned($clog2(US_CYCLES + 1));
  localparam int unsigned WB_COUNT_W = $unsigned($clog2(WB_DEPTH + 1));
  localparam int unsigned COUNT_COUNT_W = $unsigned($clog2(COUNT_DEPTH + 1));
  localparam int unsigned FILL_W = RATE_W + ELAPSED_W;
  localparam int unsigned HALF_W = ELAPSED_W / 2;
  localparam int unsigned PART_W = RATE_W + HALF_W;
  localparam int STAGES = 7;
  localparam int unsigned OUT_LEVEL_W = $unsigned($clog2(OUT_DEPTH + 1));
  localparam int unsigned FLIGHT_W = $unsigned($clog2(OUT_DEPTH + STAGES + 1));
  localparam logic [WB_COUNT_W-1:0] WB_READ_LIMIT = WB_COUNT_W'(2);

  // Window masks: filter DATA0 fields, meter rates and sizes
  localparam logic [8*REG_DATA_W-1:0] FILTER_MASK = {{7{32'h0}}, 32'h07FF_FF1F};
  localparam logic [8*REG_DATA_W-1:0] METER_MASK = {{4{32'h0}}, {4{32'h00FF_FFFF}}};

  typedef struct packed {
    commit_t       commit;
    logic          stream_ok;
    logic          early_drop;
    logic          port_disabled;
    filter_entry_t filter;
    drop_reason_e  reason;
    logic          need_meter;
  } stage_t;

  // Microsecond time
  logic [PRESCALE_W-1:0] prescale;
  logic [    TIME_W-1:0] now_us;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale <= '0;
      now_us   <= '0;
    end else if (prescale == PRESCALE_W'(US_CYCLES - 1)) begin
      prescale <= '0;
      now_us   <= now_us + 1'b1;
    end else begin
      prescale <= prescale + 1'b1;
    end
  end

  // Init sweep clears both tables
  logic [INIT_W-1:0] init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index     <= '0;
      psfp_init_done <= 1'b0;
    end else if (!psfp_init_done) begin
      init_index <= init_index + 1'b1;
      if (init_index == INIT_W'(INIT_COUNT - 1)) begin
        psfp_init_done <= 1'b1;
      end
    end
  end

  // Windows
  reg_rsp_t                        filter_rsp;
  reg_rsp_t                        meter_rsp;
  logic                            filter_cmd_pending;
  logic                            filter_cmd_write;
  // Index bits past the table and data words the entry does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [15:0]                 filter_cmd_index;
  logic     [ 7:0][REG_DATA_W-1:0] filter_cmd_data;
  logic                            filter_cmd_done;
  logic                            filter_read_valid;
  logic     [ 7:0][REG_DATA_W-1:0] filter_read_data;
  logic                            meter_cmd_pending;
  logic                            meter_cmd_write;
  logic     [15:0]                 meter_cmd_index;
  logic     [ 7:0][REG_DATA_W-1:0] meter_cmd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            meter_cmd_done;
  logic                            meter_read_valid;
  logic     [ 7:0][REG_DATA_W-1:0] meter_read_data;

  ptl_psfp_window #(
      .BASE      (16'h10C0),
      .ENTRIES   (STREAMS),
      .WRITE_MASK(FILTER_MASK)
  ) u_filter_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req       (reg_req),
      .reg_rsp       (filter_rsp),
      .cmd_pending   (filter_cmd_pending),
      .cmd_write     (filter_cmd_write),
      .cmd_index     (filter_cmd_index),
      .cmd_data      (filter_cmd_data),
      .cmd_done      (filter_cmd_done),
      .cmd_read_valid(filter_read_valid),
      .cmd_read_data (filter_read_data)
  );

  ptl_psfp_window #(
      .BASE      (16'h1100),
      .ENTRIES   (METERS),
      .WRITE_MASK(METER_MASK)
  ) u_meter_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req       (reg_req),
      .reg_rsp       (meter_rsp),
      .cmd_pending   (meter_cmd_pending),
      .cmd_write     (meter_cmd_write),
      .cmd_index     (meter_cmd_index),
      .cmd_data      (meter_cmd_data),
      .cmd_done      (meter_cmd_done),
      .cmd_read_valid(meter_read_valid),
      .cmd_read_data (meter_read_data)
  );

  assign reg_rsp = filter_rsp | meter_rsp;

  // Pipeline control. Only stage 1 can hold a frame. The later stages always advance, and a
  // frame enters them only when the output queue has room for it and every
  // frame ahead, so the downstream ready never reaches back into the stages.
  logic   [     STAGES-1:0] valid;
  stage_t [     STAGES-1:0] stage;
  logic                     hold_s1;
  logic   [     STAGES-1:0] move;
  logic                     in_hold;
  logic                     in_move;
  logic                     count_room;
  logic   [OUT_LEVEL_W-1:0] out_level;
  logic   [   FLIGHT_W-1:0] downstream;
  logic                     credit_ok;

  always_comb begin
    downstream = out_level;
    for (int i = 2; i < STAGES; i++) begin
      downstream = downstream + FLIGHT_W'(valid[i]);
    end
    credit_ok = 32'(downstream) < OUT_DEPTH;

    move = valid;
    move[1] = valid[1] && !hold_s1 && credit_ok;
    move[0] = valid[0] && (!valid[1] || move[1]);
  end

  assign psfp_ingress_commit_ready = (!valid[0] || move[0]) && !in_hold;
  assign in_move = ingress_psfp_commit_valid && psfp_ingress_commit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int i = 0; i < STAGES; i++) begin
        valid[i] <= (valid[i] && !move[i]) || ((i == 0) ? in_move : move[i-1]);
      end
    end
  end

  // Filter table
  logic                              in_stream_ok;
  logic                              filter_en;
  logic                              filter_we;
  logic          [FILTER_ADDR_W-1:0] filter_addr;
  filter_entry_t                     filter_wdata;
  filter_entry_t                     filter_rdata;
  logic                              filter_window_go;
  logic                              filter_window_read;

  assign in_stream_ok = ingress_psfp_commit.fdb.stream_valid && !ingress_psfp_commit.meta.directed
      && (32'(ingress_psfp_commit.fdb.stream) < STREAMS);

  // The window takes the table only while no frame waits on its read data
  logic filter_window_wait;

  assign filter_window_wait = filter_cmd_pending && !filter_window_read && !filter_cmd_done;
  assign filter_window_go = psfp_init_done && filter_window_wait && !valid[0];
  assign in_hold = !psfp_init_done || filter_window_wait;

  always_comb begin
    filter_en    = 1'b0;
    filter_we    = 1'b0;
    filter_addr  = FILTER_ADDR_W'(ingress_psfp_commit.fdb.stream);
    filter_wdata = '0;
    if (!psfp_init_done) begin
      filter_en   = 32'(init_index) < STREAMS;
      filter_we   = 1'b1;
      filter_addr = FILTER_ADDR_W'(init_index);
    end else if (filter_window_go) begin
      filter_en                 = 1'b1;
      filter_we                 = filter_cmd_write;
      filter_addr               = FILTER_ADDR_W'(filter_cmd_index);
      filter_wdata.enable       = filter_cmd_data[0][0];
      filter_wdata.block        = filter_cmd_data[0][1];
      filter_wdata.gate_open    = filter_cmd_data[0][2];
      filter_wdata.meter_enable = filter_cmd_data[0][3];
      filter_wdata.drop_yellow  = filter_cmd_data[0][4];
      filter_wdata.meter        = filter_cmd_data[0][15:8];
      filter_wdata.max_sdu      = filter_cmd_data[0][26:16];
    end else begin
      filter_en = in_move && in_stream_ok;
    end
  end

  ptl_ram_1rw #(
      .DEPTH(STREAMS),
      .WIDTH($bits(filter_entry_t))
  ) u_filter_ram (
      .clk  (clk),
      .en   (filter_en),
      .we   (filter_we),
      .addr (filter_addr),
      .wdata(filter_wdata),
      .rdata(filter_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_window_read <= 1'b0;
      filter_cmd_done    <= 1'b0;
    end else begin
      filter_window_read <= filter_window_go && !filter_cmd_write;
      filter_cmd_done    <= filter_window_go;
    end
  end

  // A read completes one cycle after the access, together with done
  assign filter_read_valid = filter_window_read;

  always_comb begin
    filter_read_data           = '0;
    filter_read_data[0][0]     = filter_rdata.enable;
    filter_read_data[0][1]     = filter_rdata.block;
    filter_read_data[0][2]     = filter_rdata.gate_open;
    filter_read_data[0][3]     = filter_rdata.meter_enable;
    filter_read_data[0][4]     = filter_rdata.drop_yellow;
    filter_read_data[0][15:8]  = filter_rdata.meter;
    filter_read_data[0][26:16] = filter_rdata.max_sdu;
  end

  // Stage 0: frame checks that come before the stream filter
  port_mask_t dest_s0;
  logic       early_s0;
  logic       disabled_s0;

  always_comb begin
    dest_s0 = stage[0].commit.meta.directed ? port_mask_t'(stage[0].commit.meta.dest_mask)
                                            : stage[0].commit.fdb.dest_mask;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if ((stage[0].commit.in_port == port_t'(p)) || !cfg_psfp_port[p].enable) begin
        dest_s0[p] = 1'b0;
      end
    end
    early_s0 = stage[0].commit.truncated || (stage[0].commit.err != WERR_NONE)
               || (!stage[0].commit.meta.directed && !stage[0].commit.fdb.vlan_member)
               || (dest_s0 == '0);
    disabled_s0 = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (stage[0].commit.in_port == port_t'(p)) begin
        disabled_s0 = !cfg_psfp_port[p].enable;
      end
    end
  end

  // Stage 1: filter verdict
  drop_reason_e reason_s1;
  logic         need_meter_s1;

  always_comb begin
    reason_s1 = DROP_NONE;
    if (!stage[1].early_drop) begin
      if (stage[1].port_disabled) begin
        reason_s1 = DROP_FILTER;
      end else if (stage[1].stream_ok && stage[1].filter.enable) begin
        if (stage[1].filter.block) begin
          reason_s1 = DROP_FILTER;
        end else if (!stage[1].filter.gate_open) begin
          reason_s1 = DROP_GATE;
        end else if ((stage[1].filter.max_sdu != '0)
                     && (stage[1].commit.len > len_t'(stage[1].filter.max_sdu))) begin
          reason_s1 = DROP_SDU;
        end
      end
    end
    need_meter_s1 = !stage[1].early_drop && (reason_s1 == DROP_NONE) && stage[1].stream_ok
                    && stage[1].filter.enable && stage[1].filter.meter_enable
                    && (32'(stage[1].filter.meter) < METERS);
  end

  function automatic logic [BUCKET_W-1:0] fill_bucket(input logic [BUCKET_W-1:0] bucket,
                                                      input logic [FILL_W-1:0] fill,
                                                      input logic [SIZE_W-1:0] size);
    logic [FILL_W:0] sum;
    logic [FILL_W:0] cap;
    sum = (FILL_W + 1)'(bucket) + (FILL_W + 1)'(fill);
    cap = (FILL_W + 1)'({size, RATE_FRAC_W'(0)});
    return (sum > cap) ? BUCKET_W'(cap) : BUCKET_W'(sum);
  endfunction

  // Meter verdict of stage 6
  logic         [BUCKET_W-1:0] need_s6;
  logic                        green_s6;
  logic                        yellow_s6;
  drop_reason_e                reason_s6;
  logic                        pay_s6;

  // Stage registers
  always_ff @(posedge clk) begin
    if (in_move) begin
      stage[0]           <= '0;
      stage[0].commit    <= ingress_psfp_commit;
      stage[0].stream_ok <= in_stream_ok;
    end
    if (move[0]) begin
      stage[1]               <= stage[0];
      stage[1].early_drop    <= early_s0;
      stage[1].port_disabled <= disabled_s0;
      stage[1].filter        <= stage[0].stream_ok ? filter_rdata : '0;
    end
    if (move[1]) begin
      stage[2]            <= stage[1];
      stage[2].reason     <= reason_s1;
      stage[2].need_meter <= need_meter_s1;
    end
    for (int i = 3; i < STAGES; i++) begin
      if (move[i-1]) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  // Meter table and its write buffer
  typedef struct packed {
    meter_t       meter;
    meter_entry_t entry;
  } meter_write_t;

  logic                            meter_read;
  logic                            meter_hazard;
  logic                            meter_en;
  logic                            meter_we;
  logic         [METER_ADDR_W-1:0] meter_addr;
  meter_entry_t                    meter_wdata;
  meter_entry_t                    meter_rdata;
  logic                            meter_window_go;
  logic                            meter_window_read;
  logic                            fill_busy;
  logic                            meter_busy;
  meter_write_t [    WB_DEPTH-1:0] wb_entry;
  logic         [    WB_DEPTH-1:0] wb_valid;
  logic         [  WB_COUNT_W-1:0] wb_count;
  logic                            wb_push;
  meter_write_t                    wb_push_entry;
  logic                            wb_drain;
  logic                            bypass_hit;
  meter_entry_t                    bypass_entry;

  // A metered frame waits while an older frame of the same meter is still
  // computing, so its read then finds every older update in the table or the
  // write buffer.
  always_comb begin
    meter_hazard = 1'b0;
    meter_busy   = 1'b0;
    for (int i = 2; i < STAGES; i++) begin
      if (valid[i] && stage[i].need_meter) begin
        meter_busy = 1'b1;
        if (stage[i].filter.meter == stage[1].filter.meter) begin
          meter_hazard = 1'b1;
        end
      end
    end
  end

  assign hold_s1 = need_meter_s1 && (meter_hazard || (wb_count >= WB_READ_LIMIT)
                                     || meter_cmd_pending);

  assign meter_read = move[1] && need_meter_s1;
  assign meter_window_go = psfp_init_done && meter_cmd_pending && !meter_window_read
                           && !fill_busy && !meter_cmd_done && !meter_busy && (wb_count == '0)
                           && !meter_read;
  assign wb_drain = psfp_init_done && (wb_count != '0) && !meter_read && !meter_window_go;

  always_comb begin
    meter_en    = 1'b0;
    meter_we    = 1'b0;
    meter_addr  = METER_ADDR_W'(stage[1].filter.meter);
    meter_wdata = '0;
    if (!psfp_init_done) begin
      meter_en   = 32'(init_index) < METERS;
      meter_we   = 1'b1;
      meter_addr = METER_ADDR_W'(init_index);
    end else if (meter_read) begin
      meter_en = 1'b1;
    end else if (meter_window_go) begin
      meter_en              = 1'b1;
      meter_we              = meter_cmd_write;
      meter_addr            = METER_ADDR_W'(meter_cmd_index);
      meter_wdata.cir       = meter_cmd_data[0][RATE_W-1:0];
      meter_wdata.cbs       = meter_cmd_data[1][SIZE_W-1:0];
      meter_wdata.eir       = meter_cmd_data[2][RATE_W-1:0];
      meter_wdata.ebs       = meter_cmd_data[3][SIZE_W-1:0];
      meter_wdata.committed = {meter_cmd_data[1][SIZE_W-1:0], RATE_FRAC_W'(0)};
      meter_wdata.excess    = {meter_cmd_data[3][SIZE_W-1:0], RATE_FRAC_W'(0)};
      meter_wdata.last_us   = now_us;
    end else if (wb_drain) begin
      meter_en    = 1'b1;
      meter_we    = 1'b1;
      meter_addr  = METER_ADDR_W'(wb_entry[0].meter);
      meter_wdata = wb_entry[0].entry;
    end
  end

  ptl_ram_1rw #(
      .DEPTH(METERS),
      .WIDTH($bits(meter_entry_t))
  ) u_meter_ram (
      .clk  (clk),
      .en   (meter_en),
      .we   (meter_we),
      .addr (meter_addr),
      .wdata(meter_wdata),
      .rdata(meter_rdata)
  );

  // A window read shows both buckets filled up to now. The fill is
  // multiplied out bit by bit, since software reads are rare.
  logic         [          ELAPSED_W-1:0] fill_multiplier;
  logic         [$clog2(ELAPSED_W+1)-1:0] fill_steps;
  logic                                   fill_done;
  logic         [             FILL_W-1:0] fill_committed;
  logic         [             FILL_W-1:0] fill_excess;
  // The time of the last charge is only needed for the elapsed time
  /* verilator lint_off UNUSEDSIGNAL */
  meter_entry_t                           window_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [             TIME_W-1:0] window_since;

  logic                                   fill_load;

  assign fill_busy    = fill_load || (fill_steps != '0);
  assign window_since = now_us - window_entry.last_us;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_window_read <= 1'b0;
      fill_load         <= 1'b0;
      fill_steps        <= '0;
      fill_done         <= 1'b0;
      meter_cmd_done    <= 1'b0;
    end else begin
      meter_window_read <= meter_window_go && !meter_cmd_write;
      fill_load         <= meter_window_read;
      fill_done         <= fill_steps == 1;
      meter_cmd_done    <= (meter_window_go && meter_cmd_write) || (fill_steps == 1);
      if (fill_load) begin
        fill_steps <= ($clog2(ELAPSED_W + 1))'(ELAPSED_W);
      end else if (fill_steps != '0) begin
        fill_steps <= fill_steps - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meter_window_read) begin
      window_entry <= meter_rdata;
    end
    if (fill_load) begin
      fill_multiplier <= (window_since >= TIME_W'({ELAPSED_W{1'b1}})) ? '1
                                                                      : ELAPSED_W'(window_since);
      fill_committed <= '0;
      fill_excess <= '0;
    end else if (fill_steps != '0) begin
      fill_multiplier <= fill_multiplier << 1;
      fill_committed  <= (fill_committed << 1)
                         + (fill_multiplier[ELAPSED_W-1] ? FILL_W'(window_entry.cir) : '0);
      fill_excess     <= (fill_excess << 1)
                         + (fill_multiplier[ELAPSED_W-1] ? FILL_W'(window_entry.eir) : '0);
    end
  end

  // Software sees whole bytes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUCKET_W-1:0] window_committed;
  logic [BUCKET_W-1:0] window_excess;
  /* verilator lint_on UNUSEDSIGNAL */

  assign window_committed = fill_bucket(window_entry.committed, fill_committed, window_entry.cbs);
  assign window_excess    = fill_bucket(window_entry.excess, fill_excess, window_entry.ebs);
  assign meter_read_valid = fill_done;

  always_comb begin
    meter_read_data    = '0;
    meter_read_data[0] = 32'(window_entry.cir);
    meter_read_data[1] = 32'(window_entry.cbs);
    meter_read_data[2] = 32'(window_entry.eir);
    meter_read_data[3] = 32'(window_entry.ebs);
    meter_read_data[4] = 32'(window_committed[BUCKET_W-1:RATE_FRAC_W]);
    meter_read_data[5] = 32'(window_excess[BUCKET_W-1:RATE_FRAC_W]);
  end

  // Write buffer, oldest entry first
  always_comb begin
    bypass_hit   = 1'b0;
    bypass_entry = wb_entry[0].entry;
    for (int unsigned i = 0; i < WB_DEPTH; i++) begin
      if (wb_valid[i] && (wb_entry[i].meter == stage[1].filter.meter)) begin
        bypass_hit   = 1'b1;
        bypass_entry = wb_entry[i].entry;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= '0;
      wb_count <= '0;
    end else begin
      wb_count <= wb_count + WB_COUNT_W'(wb_push) - WB_COUNT_W'(wb_drain);
      for (int unsigned i = 0; i < WB_DEPTH; i++) begin
        if (wb_drain) begin
          wb_valid[i] <= (i + 1 < WB_DEPTH) ? wb_valid[i+1] : 1'b0;
        end
        if (wb_push && (32'(wb_count) - 32'(wb_drain) == i)) begin
          wb_valid[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < WB_DEPTH; i++) begin
      if (wb_drain && (i + 1 < WB_DEPTH)) begin
        wb_entry[i] <= wb_entry[i+1];
      end
      if (wb_push && (32'(wb_count) - 32'(wb_drain) == i)) begin
        wb_entry[i] <= wb_push_entry;
      end
    end
  end

  // Meter stages: bucket state, elapsed time, fill, filled buckets, charge
  logic                         bypass_s2;
  meter_entry_t                 bypass_entry_s2;
  meter_entry_t                 meter_s3;
  logic         [   TIME_W-1:0] now_s3;
  logic         [   TIME_W-1:0] since_s3;
  meter_entry_t                 meter_s4;
  logic         [   TIME_W-1:0] now_s4;
  logic         [ELAPSED_W-1:0] elapsed_s4;
  meter_entry_t                 meter_s5;
  logic         [   TIME_W-1:0] now_s5;
  logic         [   PART_W-1:0] committed_low_s5;
  logic         [   PART_W-1:0] committed_high_s5;
  logic         [   PART_W-1:0] excess_low_s5;
  logic         [   PART_W-1:0] excess_high_s5;
  meter_entry_t                 meter_s6;
  logic         [   TIME_W-1:0] now_s6;
  logic         [ BUCKET_W-1:0] filled_committed_s6;
  logic         [ BUCKET_W-1:0] filled_excess_s6;

  assign since_s3 = now_s3 - meter_s3.last_us;

  always_ff @(posedge clk) begin
    if (meter_read) begin
      bypass_s2       <= bypass_hit;
      bypass_entry_s2 <= bypass_entry;
    end
    if (move[2]) begin
      meter_s3 <= bypass_s2 ? bypass_entry_s2 : meter_rdata;
      now_s3   <= now_us;
    end
    if (move[3]) begin
      meter_s4   <= meter_s3;
      now_s4     <= now_s3;
      elapsed_s4 <= (since_s3 >= TIME_W'({ELAPSED_W{1'b1}})) ? '1 : ELAPSED_W'(since_s3);
    end
    // The products are split in two halves of the elapsed time to keep the
    // multiplier inside one cycle, and the halves are added with the bucket
    if (move[4]) begin
      meter_s5          <= meter_s4;
      now_s5            <= now_s4;
      committed_low_s5  <= PART_W'(meter_s4.cir) * PART_W'(elapsed_s4[HALF_W-1:0]);
      committed_high_s5 <= PART_W'(meter_s4.cir) * PART_W'(elapsed_s4[ELAPSED_W-1:HALF_W]);
      excess_low_s5     <= PART_W'(meter_s4.eir) * PART_W'(elapsed_s4[HALF_W-1:0]);
      excess_high_s5    <= PART_W'(meter_s4.eir) * PART_W'(elapsed_s4[ELAPSED_W-1:HALF_W]);
    end
    if (move[5]) begin
      meter_s6 <= meter_s5;
      now_s6 <= now_s5;
      filled_committed_s6 <= fill_bucket(
          meter_s5.committed,
          FILL_W'(committed_low_s5) + (FILL_W'(committed_high_s5) << HALF_W),
          meter_s5.cbs
      );
      filled_excess_s6 <= fill_bucket(
          meter_s5.excess,
          FILL_W'(excess_low_s5) + (FILL_W'(excess_high_s5) << HALF_W),
          meter_s5.ebs
      );
    end
  end

  // Charge in stage 6
  always_comb begin
    need_s6   = BUCKET_W'({stage[6].commit.len, RATE_FRAC_W'(0)});
    green_s6  = filled_committed_s6 >= need_s6;
    yellow_s6 = stage[6].need_meter && !green_s6 && (filled_excess_s6 >= need_s6);
    reason_s6 = stage[6].reason;
    pay_s6    = 1'b0;
    if (stage[6].need_meter) begin
      if (green_s6 || (yellow_s6 && !stage[6].filter.drop_yellow)) begin
        pay_s6 = 1'b1;
      end else begin
        reason_s6 = DROP_METER;
      end
    end

    wb_push_entry = '0;
    wb_push_entry.meter = stage[6].filter.meter;
    wb_push_entry.entry = meter_s6;
    wb_push_entry.entry.last_us = now_s6;
    wb_push_entry.entry.committed = green_s6 ? (filled_committed_s6 - need_s6)
                                             : filled_committed_s6;
    wb_push_entry.entry.excess = green_s6 ? filled_excess_s6 : (filled_excess_s6 - need_s6);
  end

  assign wb_push = move[6] && pay_s6;

  // Output queue and counter records
  typedef struct packed {
    commit_t      commit;
    stream_side_t side;
    logic         count;
    psfp_count_t  record;
  } out_t;

  out_t out_entry;
  out_t out_head;
  // The credit check keeps the queue from filling, as the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_empty;
  logic out_pop;
  logic count_full;
  logic count_empty;
  // Only full and empty of the counter queue matter
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_COUNT_W-1:0] count_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    out_entry                   = '0;
    out_entry.commit            = stage[6].commit;
    out_entry.side.early_drop   = stage[6].early_drop;
    out_entry.side.reason       = reason_s6;
    out_entry.side.stream_valid = stage[6].stream_ok;
    out_entry.side.stream       = stage[6].commit.fdb.stream;
    out_entry.record.stream     = stage[6].commit.fdb.stream;
    out_entry.record.matched    = stage[6].stream_ok && !stage[6].early_drop;
    out_entry.record.yellow     = yellow_s6;
    out_entry.count             = out_entry.record.matched || out_entry.record.yellow;
  end

  ptl_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (move[6]),
      .push_data(out_entry),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_level)
  );

  assign count_room = !count_full;
  assign psfp_frer_commit_valid = !out_empty && count_room;
  assign psfp_frer_commit = out_head.commit;
  assign psfp_frer_side = out_head.side;
  assign out_pop = psfp_frer_commit_valid && frer_psfp_commit_ready;

  ptl_fifo #(
      .WIDTH($bits(psfp_count_t)),
      .DEPTH(COUNT_DEPTH)
  ) u_count_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_pop && out_head.count),
      .push_data(out_head.record),
      .full     (count_full),
      .pop      (count_psfp_ready && !count_empty),
      .pop_data (psfp_count),
      .empty    (count_empty),
      .count    (count_level)
  );

  assign psfp_count_valid = !count_empty;

endmodule
