// FDB maintenance: init sweep, window commands, learning and aging.
//
// Every operation reads one set, registers it, decides the new set in the next
// cycle and writes it back, using the RAM port only in cycles without a lookup.
// One operation runs at a time, so two updates of one set never overlap and
// they reach the table in the order they started. Window commands go first
// (a flush is one command stepping through every set), then queued learns,
// then the aging sweep one set per step.
module ptl_fdb_engine
  import ptl_pkg::*;
  import ptl_fdb_pkg::*;
#(
    parameter int unsigned SETS = FDB_SETS,
    parameter int unsigned TICK_CYCLES = 3_200_000,
    parameter int unsigned LEARN_DEPTH = 8,
    localparam int unsigned SET_W = $unsigned($clog2(SETS)),
    localparam int unsigned WAY_W = $unsigned($clog2(FDB_WAYS))
) (
    input logic clk,
    input logic rst_n,

    // RAM port, taken only when port_free
    input  logic                 port_free,
    output logic                 ram_en,
    output logic                 ram_we,
    output logic     [SET_W-1:0] ram_addr,
    output fdb_set_t             ram_wdata,
    input  fdb_set_t             ram_rdata,
    output logic                 init_done,

    input  logic   learn_valid,
    input  learn_t learn,
    output logic   learn_drop_queue,
    output logic   learn_drop_set,

    // Aging period in ticks of TICK_CYCLES, 0 stops aging
    input logic [15:0] age_period,

    // Window commands
    input  logic                   cmd_pending,
    input  fdb_cmd_e               cmd_op,
    input  logic       [SET_W-1:0] cmd_set,
    input  logic       [WAY_W-1:0] cmd_way,
    input  fdb_entry_t             cmd_data,
    output logic                   cmd_start,
    output logic                   cmd_result,
    output logic                   cmd_error,
    output logic                   cmd_ecc,
    output logic       [WAY_W-1:0] cmd_result_way,
    output fdb_entry_t             cmd_entry,
    output logic                   cmd_done,

    output logic parity_error
);

  localparam int unsigned TICK_W = $unsigned($clog2(TICK_CYCLES));
  localparam logic [TICK_W-1:0] TICK_LAST = TICK_W'(TICK_CYCLES - 1);
  localparam logic [SET_W-1:0] SET_LAST = SET_W'(SETS - 1);

  typedef enum logic [2:0] {
    OP_LEARN,
    OP_AGE,
    OP_FLUSH,
    OP_READ,
    OP_WRITE,
    OP_INSERT,
    OP_DELETE
  } op_e;

  typedef enum logic [2:0] {
    M_INIT,
    M_IDLE,
    M_READ,
    M_DATA,
    M_DECIDE,
    M_WRITE
  } maint_state_e;

  // Learn queue
  logic learn_accept;
  logic learn_full;
  logic learn_empty;
  logic learn_pop;
  learn_t learn_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is only watched by the checker
  logic [$clog2(LEARN_DEPTH+1)-1:0] learn_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Multicast source addresses are never learned
  assign learn_accept = learn_valid && init_done && !learn.sa[40];

  ptl_fifo #(
      .WIDTH($bits(learn_t)),
      .DEPTH(LEARN_DEPTH)
  ) u_learn_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (learn_accept && !learn_full),
      .push_data(learn),
      .full     (learn_full),
      .pop      (learn_pop),
      .pop_data (learn_head),
      .empty    (learn_empty),
      .count    (learn_count)
  );

  // Aging period
  logic [TICK_W-1:0] tick_count;
  logic              tick;
  logic [      15:0] age_elapsed;
  logic              age_due;
  logic              age_active;
  logic [ SET_W-1:0] age_set;
  logic              age_step;

  assign tick = (tick_count == TICK_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else begin
      tick_count <= tick ? '0 : tick_count + 1'b1;
    end
  end

  assign age_due = (age_period != '0) && tick && (age_elapsed >= age_period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_elapsed <= '0;
    end else if (age_period == '0) begin
      age_elapsed <= '0;
    end else if (tick) begin
      age_elapsed <= age_due ? '0 : age_elapsed + 1'b1;
    end
  end

  // A sweep still running when the next one falls due simply carries on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_active <= 1'b0;
      age_set <= '0;
    end else if (age_step) begin
      age_active <= (age_set != SET_LAST) || age_due;
      age_set <= (age_set == SET_LAST) ? '0 : age_set + 1'b1;
    end else if (age_due) begin
      age_active <= 1'b1;
    end
  end

  // Operation start
  maint_state_e mstate;
  op_e op_kind;
  logic [SET_W-1:0] op_set;
  mac_t op_mac;
  vid_t op_vid;
  port_t op_port;
  logic [WAY_W-1:0] op_way;
  fdb_entry_t op_entry;
  logic [SET_W-1:0] init_set;
  logic [SET_W-1:0] flush_set;
  logic flush_active;
  logic flush_last;
  logic [SET_W-1:0] learn_set;
  logic [SET_W-1:0] key_set;
  fdb_set_t rd_set_q;
  fdb_set_t wr_set_q;
  logic engine_free;
  logic start_flush_step;
  logic start_learn;

  ptl_fdb_hash #(
      .SET_W(SET_W)
  ) u_learn_hash (
      .mac(learn_head.sa),
      .vid(learn_head.vid),
      .set(learn_set)
  );

  ptl_fdb_hash #(
      .SET_W(SET_W)
  ) u_key_hash (
      .mac(cmd_data.mac),
      .vid(cmd_data.vid),
      .set(key_set)
  );

  // The next operation starts in the cycle a write-back goes out, so an
  // operation with a write-back takes four cycles
  assign engine_free = (mstate == M_IDLE) || ((mstate == M_WRITE) && port_free);
  assign cmd_start = engine_free && cmd_pending && !flush_active;
  assign start_flush_step = engine_free && flush_active;
  assign start_learn = engine_free && !cmd_pending && !flush_active && !learn_empty;
  assign age_step = engine_free && !cmd_pending && !flush_active && learn_empty && age_active;
  assign learn_pop = start_learn;

  always_ff @(posedge clk) begin
    if (cmd_start) begin
      case (cmd_op)
        CMD_INSERT, CMD_DELETE: op_set <= key_set;
        CMD_FLUSH: op_set <= '0;
        CMD_READ, CMD_WRITE: op_set <= cmd_set;
        default: op_set <= cmd_set;
      endcase
      op_mac   <= cmd_data.mac;
      op_vid   <= cmd_data.vid;
      op_way   <= cmd_way;
      op_port  <= '0;
      op_entry <= cmd_data;
    end else if (start_flush_step) begin
      op_set <= flush_set;
    end else if (start_learn) begin
      op_set  <= learn_set;
      op_mac  <= learn_head.sa;
      op_vid  <= learn_head.vid;
      op_port <= learn_head.port;
    end else if (age_step) begin
      op_set <= age_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_kind <= OP_LEARN;
    end else if (cmd_start) begin
      case (cmd_op)
        CMD_READ: op_kind <= OP_READ;
        CMD_WRITE: op_kind <= OP_WRITE;
        CMD_INSERT: op_kind <= OP_INSERT;
        CMD_DELETE: op_kind <= OP_DELETE;
        CMD_FLUSH: op_kind <= OP_FLUSH;
        default: op_kind <= OP_FLUSH;
      endcase
    end else if (start_flush_step) begin
      op_kind <= OP_FLUSH;
    end else if (start_learn) begin
      op_kind <= OP_LEARN;
    end else if (age_step) begin
      op_kind <= OP_AGE;
    end
  end

  // A flush is started by its command and then steps through the sets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active <= 1'b0;
      flush_set <= '0;
    end else if (cmd_start && (cmd_op == CMD_FLUSH)) begin
      flush_active <= (SETS > 1);
      flush_set <= SET_W'(1);
    end else if (start_flush_step) begin
      flush_active <= (flush_set != SET_LAST);
      flush_set <= flush_set + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_last <= 1'b0;
    end else if (cmd_start || start_flush_step) begin
      flush_last <= cmd_start ? (SETS == 1) : (flush_set == SET_LAST);
    end
  end

  // Way classification of the set read back
  logic [FDB_WAYS-1:0] way_bad;
  logic [FDB_WAYS-1:0] way_live;
  logic [FDB_WAYS-1:0] way_match;
  logic [FDB_WAYS-1:0] way_dynamic;
  logic match_any;
  logic [WAY_W-1:0] match_way;
  logic free_any;
  logic [WAY_W-1:0] free_way;
  logic dynamic_any;
  logic [WAY_W-1:0] oldest_way;
  logic [1:0] oldest_age;

  always_comb begin
    match_any = 1'b0;
    match_way = '0;
    free_any  = 1'b0;
    free_way  = '0;
    for (int unsigned w = 0; w < FDB_WAYS; w++) begin
      way_bad[w] = ^rd_set_q[w];
      way_live[w] = rd_set_q[w].valid && !way_bad[w];
      way_match[w] = way_live[w] && (rd_set_q[w].mac == op_mac) && (rd_set_q[w].vid == op_vid);
      way_dynamic[w] = way_live[w] && !rd_set_q[w].is_static;
      if (way_match[w] && !match_any) begin
        match_any = 1'b1;
        match_way = WAY_W'(w);
      end
      if (!way_live[w] && !free_any) begin
        free_any = 1'b1;
        free_way = WAY_W'(w);
      end
    end

    dynamic_any = 1'b0;
    oldest_way  = '0;
    oldest_age  = '0;
    for (int unsigned w = 0; w < FDB_WAYS; w++) begin
      if (way_dynamic[w] && (!dynamic_any || (rd_set_q[w].age > oldest_age))) begin
        dynamic_any = 1'b1;
        oldest_way  = WAY_W'(w);
        oldest_age  = rd_set_q[w].age;
      end
    end
  end

  // New entries
  fdb_entry_t learn_entry;
  fdb_entry_t write_entry;
  fdb_entry_t insert_entry;

  always_comb begin
    learn_entry = '0;
    learn_entry.valid = 1'b1;
    learn_entry.mac = op_mac;
    learn_entry.vid = op_vid;
    learn_entry.mask = port_mask_t'(1) << op_port;
    learn_entry = seal(learn_entry);

    write_entry = op_entry;
    write_entry.age = '0;
    write_entry = seal(write_entry);

    insert_entry = op_entry;
    insert_entry.valid = 1'b1;
    insert_entry.age = '0;
    insert_entry = seal(insert_entry);
  end

  // Decision
  fdb_set_t new_set;
  logic need_write;
  logic decide_drop;
  logic decide_error;
  logic decide_ecc;
  logic [WAY_W-1:0] decide_way;
  logic decide_parity;

  always_comb begin
    new_set = rd_set_q;
    need_write = 1'b0;
    decide_drop = 1'b0;
    decide_error = 1'b0;
    decide_ecc = 1'b0;
    decide_way = match_way;
    decide_parity = 1'b0;
    case (op_kind)
      OP_LEARN: begin
        // A static entry is never moved by learning
        if (match_any) begin
          if (!rd_set_q[match_way].is_static &&
              ((rd_set_q[match_way].mask != learn_entry.mask) ||
               (rd_set_q[match_way].age != 2'd0))) begin
            new_set[match_way] = learn_entry;
            need_write = 1'b1;
          end
        end else if (free_any) begin
          new_set[free_way] = learn_entry;
          need_write = 1'b1;
        end else if (dynamic_any) begin
          new_set[oldest_way] = learn_entry;
          need_write = 1'b1;
        end else begin
          decide_drop = 1'b1;
        end
      end
      OP_AGE, OP_FLUSH: begin
        for (int unsigned w = 0; w < FDB_WAYS; w++) begin
          if (way_bad[w]) begin
            new_set[w] = '0;
            need_write = 1'b1;
            decide_parity = 1'b1;
          end else if (way_dynamic[w]) begin
            need_write = 1'b1;
            if ((op_kind == OP_FLUSH) || (rd_set_q[w].age >= AGE_REMOVE)) begin
              new_set[w] = '0;
            end else begin
              new_set[w].age = rd_set_q[w].age + 1'b1;
              new_set[w] = seal(new_set[w]);
            end
          end
        end
      end
      OP_READ: begin
        decide_way = op_way;
        decide_ecc = way_bad[op_way];
      end
      OP_WRITE: begin
        decide_way = op_way;
        new_set[op_way] = write_entry;
        need_write = 1'b1;
      end
      OP_INSERT: begin
        if (match_any || free_any) begin
          decide_way = match_any ? match_way : free_way;
          new_set[decide_way] = insert_entry;
          need_write = 1'b1;
        end else begin
          decide_error = 1'b1;
        end
      end
      OP_DELETE: begin
        if (match_any) begin
          new_set[match_way] = '0;
          need_write = 1'b1;
        end else begin
          decide_error = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mstate <= M_INIT;
      init_set <= '0;
      init_done <= 1'b0;
    end else begin
      case (mstate)
        M_INIT: begin
          if (init_set == SET_LAST) begin
            init_done <= 1'b1;
            mstate <= M_IDLE;
          end
          init_set <= init_set + 1'b1;
        end
        M_IDLE: begin
          if (cmd_start || start_flush_step || start_learn || age_step) begin
            mstate <= M_READ;
          end
        end
        M_READ: begin
          if (port_free) begin
            mstate <= M_DATA;
          end
        end
        M_DATA: begin
          mstate <= M_DECIDE;
        end
        M_DECIDE: begin
          mstate <= need_write ? M_WRITE : M_IDLE;
        end
        M_WRITE: begin
          if (port_free) begin
            mstate <= (cmd_start || start_flush_step || start_learn || age_step) ? M_READ : M_IDLE;
          end
        end
        default: begin
          mstate <= M_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (mstate == M_DATA) begin
      rd_set_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (mstate == M_DECIDE) begin
      wr_set_q <= new_set;
    end
  end

  // RAM requests
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = op_set;
    ram_wdata = wr_set_q;
    case (mstate)
      M_INIT: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = init_set;
        ram_wdata = '0;
      end
      M_READ: begin
        ram_en = 1'b1;
      end
      M_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      M_IDLE, M_DATA, M_DECIDE: begin
      end
      default: begin
      end
    endcase
  end

  // Results
  logic op_is_cmd;
  logic op_end;

  assign op_is_cmd = (op_kind != OP_LEARN) && (op_kind != OP_AGE);
  assign op_end = ((mstate == M_DECIDE) && !need_write) || ((mstate == M_WRITE) && port_free);

  assign cmd_result = (mstate == M_DECIDE) && op_is_cmd && (op_kind != OP_FLUSH);
  assign cmd_error = decide_error;
  assign cmd_ecc = decide_ecc;
  assign cmd_result_way = decide_way;
  assign cmd_entry = rd_set_q[op_way];
  assign cmd_done = op_end && op_is_cmd && ((op_kind != OP_FLUSH) || flush_last);

  assign learn_drop_queue = learn_accept && learn_full;
  assign learn_drop_set = (mstate == M_DECIDE) && (op_kind == OP_LEARN) && decide_drop;
  assign parity_error = (mstate == M_DECIDE) && decide_parity;

endmodule
