// Gate control of one network port. A look-ahead walker reads the operating
// list one entry at a time, a fixed horizon ahead of local time, and turns the
// entries into open intervals per class, kept in a short queue per class. The
// queues give the present gate states and the next two intervals each class
// can use, so the scheduler never searches the list. Hold and release entries
// leave as time-tagged events and set the present hold state at their time.
module ptl_gate_port
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
#(
    parameter bit          IS_LINK    = 1'b1,
    parameter int unsigned HORIZON_NS = 8000,
    parameter int unsigned SPAN_DEPTH = 6,
    parameter int unsigned HOLD_DEPTH = 4,
    // Longest interval a frame can be fitted into, longer ones count as this
    parameter int unsigned LONGEST_CAP_NS = 7600
) (
    input logic clk,
    input logic rst_n,

    // Time now, PTP and local, taken in the same cycle
    input logic   [    31:0] now_sec,
    input logic   [NS_W-1:0] now_ns,
    input ltime_t            now_lin,
    input logic              step,

    // Port register block
    input  logic                  reg_valid,
    input  logic                  reg_write,
    input  logic [           5:0] reg_offset,
    input  logic [REG_DATA_W-1:0] reg_wdata,
    input  logic [           3:0] reg_wstrb,
    output logic [REG_DATA_W-1:0] reg_rdata,
    output logic                  reg_error,

    // List entries from the table window
    input  logic        access_valid,
    input  gcl_access_t access,
    output logic        access_done,
    output logic        access_error,
    output gcl_entry_t  access_rdata,

    // Gate view for the scheduler
    output logic                         gated,
    output logic       [NUM_CLASSES-1:0] open_now,
    output class_win_t [NUM_CLASSES-1:0] class_win,
    output logic       [           15:0] guard_ns,
    // Longest open interval per class over a whole cycle, zero for a class
    // that never opens
    output logic                         longest_known,
    output rel_t       [NUM_CLASSES-1:0] class_longest,

    // Preemption hold
    output logic      hold_now,
    output logic      hold_evt_valid,
    output hold_evt_t hold_evt,
    input  logic      hold_evt_ready,

    output logic swap_error
);

  localparam logic [5:0] REG_CTRL = 6'h00;
  localparam logic [5:0] REG_ADMIN_LEN = 6'h04;
  localparam logic [5:0] REG_ADMIN_BASE_NS = 6'h08;
  localparam logic [5:0] REG_ADMIN_BASE_SEC = 6'h0C;
  localparam logic [5:0] REG_ADMIN_CYCLE = 6'h10;
  localparam logic [5:0] REG_SWAP_NS = 6'h14;
  localparam logic [5:0] REG_SWAP_SEC = 6'h18;
  localparam logic [5:0] REG_GUARD = 6'h1C;
  localparam logic [5:0] REG_OPER_LEN = 6'h20;
  localparam logic [5:0] REG_OPER_CYCLE = 6'h24;
  localparam logic [NS_W-1:0] CYCLE_RESET = NS_W'(1_000_000);
  localparam int unsigned LEN_FIELD_W = 9;
  localparam int unsigned SPAN_COUNT_W = $clog2(SPAN_DEPTH + 1);
  localparam ltime_t HORIZON = ltime_t'(HORIZON_NS);
  // A far list start or swap is looked at again after this long
  localparam ltime_t RETRY_NS = ltime_t'(32'd1 << 29);
  localparam ltime_t FAR_GAP_NS = ltime_t'(32'd1 << 30);

  function automatic logic earlier(input ltime_t a, input ltime_t b);
    ltime_t difference;
    difference = a - b;
    return difference[LTIME_W-1];
  endfunction

  function automatic logic [REG_DATA_W-1:0] merge(input logic [REG_DATA_W-1:0] current,
                                                  input logic [REG_DATA_W-1:0] update,
                                                  input logic [3:0] strobe);
    logic [REG_DATA_W-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? update[8*b+:8] : current[8*b+:8];
    end
    return result;
  endfunction

  function automatic rel_t rel_of(input ltime_t at, input ltime_t now);
    ltime_t difference;
    difference = at - now;
    if (difference[LTIME_W-1]) return '0;
    if (difference >= ltime_t'(REL_MAX)) return REL_MAX;
    return rel_t'(difference);
  endfunction

  // Registers
  logic                   ctrl_enable;
  logic                   swap_armed;
  logic                   oper_bank;
  logic [LEN_FIELD_W-1:0] admin_len;
  logic [       NS_W-1:0] admin_base_ns;
  logic [           31:0] admin_base_sec;
  logic [       NS_W-1:0] admin_cycle;
  logic [       NS_W-1:0] swap_ns;
  logic [           31:0] swap_sec;
  logic [           15:0] guard;
  logic [LEN_FIELD_W-1:0] oper_len;
  logic [       NS_W-1:0] oper_cycle;
  logic [       NS_W-1:0] oper_base_ns;
  logic [           31:0] oper_base_sec;

  logic                   reg_admin;
  logic                   admin_refused;
  logic                   enable_rise;
  logic                   swap_request;
  logic                   swap_apply;
  logic [ REG_DATA_W-1:0] write_value;
  logic [ REG_DATA_W-1:0] old_value;

  assign guard_ns = guard;
  assign reg_admin = reg_offset inside {REG_ADMIN_LEN, REG_ADMIN_BASE_NS, REG_ADMIN_BASE_SEC,
                                        REG_ADMIN_CYCLE, REG_SWAP_NS, REG_SWAP_SEC};
  assign admin_refused = reg_valid && reg_write && reg_admin && swap_armed;
  assign write_value = merge(old_value, reg_wdata, reg_wstrb);
  assign enable_rise = reg_valid && reg_write && (reg_offset == REG_CTRL) && reg_wstrb[0]
                       && reg_wdata[0] && !ctrl_enable;
  assign swap_request = reg_valid && reg_write && (reg_offset == REG_CTRL) && reg_wstrb[0]
                        && reg_wdata[1] && !swap_armed;

  always_comb begin
    old_value = '0;
    case (reg_offset)
      REG_CTRL:           old_value = {27'b0, oper_bank, 2'b0, swap_armed, ctrl_enable};
      REG_ADMIN_LEN:      old_value = 32'(admin_len);
      REG_ADMIN_BASE_NS:  old_value = 32'(admin_base_ns);
      REG_ADMIN_BASE_SEC: old_value = admin_base_sec;
      REG_ADMIN_CYCLE:    old_value = 32'(admin_cycle);
      REG_SWAP_NS:        old_value = 32'(swap_ns);
      REG_SWAP_SEC:       old_value = swap_sec;
      REG_GUARD:          old_value = 32'(guard);
      REG_OPER_LEN:       old_value = 32'(oper_len);
      REG_OPER_CYCLE:     old_value = 32'(oper_cycle);
      default:            old_value = '0;
    endcase
  end

  assign reg_rdata = old_value;
  assign reg_error = admin_refused;

  // Length 0 reads as 1 and anything past the table as 256
  function automatic logic [LEN_FIELD_W-1:0] clamp_len(input logic [LEN_FIELD_W-1:0] value);
    if (value == '0) return LEN_FIELD_W'(1);
    if (value > LEN_FIELD_W'(GCL_ENTRIES)) return LEN_FIELD_W'(GCL_ENTRIES);
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable    <= 1'b0;
      admin_len      <= LEN_FIELD_W'(1);
      admin_base_ns  <= '0;
      admin_base_sec <= '0;
      admin_cycle    <= CYCLE_RESET;
      swap_ns        <= '0;
      swap_sec       <= '0;
      guard          <= '0;
    end else if (reg_valid && reg_write && !admin_refused) begin
      case (reg_offset)
        REG_CTRL:           ctrl_enable <= write_value[0];
        REG_ADMIN_LEN:      admin_len <= clamp_len(write_value[LEN_FIELD_W-1:0]);
        REG_ADMIN_BASE_NS:  admin_base_ns <= write_value[NS_W-1:0];
        REG_ADMIN_BASE_SEC: admin_base_sec <= write_value;
        REG_ADMIN_CYCLE:    admin_cycle <= write_value[NS_W-1:0];
        REG_SWAP_NS:        swap_ns <= write_value[NS_W-1:0];
        REG_SWAP_SEC:       swap_sec <= write_value;
        REG_GUARD:          guard <= write_value[15:0];
        default: begin
        end
      endcase
    end
  end

  // Start finder jobs: the operating list from now, or the admin list from
  // the swap time
  typedef enum logic [1:0] {
    JOB_NONE,
    JOB_START,
    JOB_SWAP
  } job_e;

  logic start_pending;
  logic start_floor;
  logic swap_pending;
  logic swap_check;
  job_e job_running;
  logic job_check;
  logic phase_start;
  logic phase_ceil;
  logic phase_busy;
  logic phase_done;
  ltime_t phase_ref_lin;
  ltime_t phase_start_lin;
  logic phase_near;
  logic phase_far;

  logic [31:0] job_ref_sec;
  ltime_t job_request_lin;
  ltime_t swap_request_lin;
  logic [NS_W-1:0] job_ref_ns;
  logic [31:0] job_base_sec;
  logic [NS_W-1:0] job_base_ns;
  logic [NS_W-1:0] job_cycle;

  assign phase_start = !phase_busy && (job_running == JOB_NONE) && (start_pending || swap_pending);
  assign phase_ceil  = start_pending ? !start_floor : 1'b1;

  // A swap less than the minimum ahead is refused by its distance at the
  // write, since its job can wait behind a start job for about 140 cycles
  always_ff @(posedge clk) begin
    if (swap_request) begin
      swap_request_lin <= now_lin;
    end
  end

  assign job_request_lin = start_pending ? now_lin : swap_request_lin;

  always_comb begin
    if (start_pending) begin
      job_ref_sec  = now_sec;
      job_ref_ns   = now_ns;
      job_base_sec = oper_base_sec;
      job_base_ns  = oper_base_ns;
      job_cycle    = oper_cycle;
    end else begin
      job_ref_sec  = swap_sec;
      job_ref_ns   = swap_ns;
      job_base_sec = admin_base_sec;
      job_base_ns  = admin_base_ns;
      job_cycle    = admin_cycle;
    end
  end

  ptl_gate_phase u_phase (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (phase_start),
      .ceil_mode  (phase_ceil),
      .now_sec    (now_sec),
      .now_ns     (now_ns),
      .now_lin    (now_lin),
      .request_lin(job_request_lin),
      .ref_sec    (job_ref_sec),
      .ref_ns     (job_ref_ns),
      .base_sec   (job_base_sec),
      .base_ns    (job_base_ns),
      .cycle_ns   (job_cycle),
      .busy       (phase_busy),
      .done       (phase_done),
      .ref_lin    (phase_ref_lin),
      .start_lin  (phase_start_lin),
      .ref_near   (phase_near),
      .far        (phase_far)
  );

  // Swap state. The walker applies the swap when it reaches the swap time,
  // and the registers follow when local time gets there.
  logic   swap_ready;
  logic   swap_far;
  ltime_t swap_lin;
  ltime_t swap_start_lin;
  ltime_t start_retry_lin;
  ltime_t swap_retry_lin;
  logic   start_far;
  logic   start_done;
  logic   start_valid;
  logic   restart;
  logic   start_retry;
  logic   swap_unknown;
  ltime_t start_ref_lin;
  ltime_t start_first_lin;

  assign swap_apply = swap_armed && swap_ready && !earlier(now_lin, swap_lin);
  assign swap_unknown = swap_armed && !swap_ready && !swap_far;
  assign start_retry = start_far && !earlier(
      now_lin, start_retry_lin
  ) && ctrl_enable && (job_running == JOB_NONE) && !start_pending;

  // The walker restarts on each new start job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else if (restart) begin
      start_valid <= 1'b0;
    end else if (start_done) begin
      start_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
      start_floor   <= 1'b0;
      swap_pending  <= 1'b0;
      swap_check    <= 1'b0;
      job_running   <= JOB_NONE;
      job_check     <= 1'b0;
      swap_armed    <= 1'b0;
      swap_ready    <= 1'b0;
      swap_far      <= 1'b0;
      start_far     <= 1'b0;
      start_done    <= 1'b0;
      swap_error    <= 1'b0;
      oper_bank     <= 1'b0;
      oper_len      <= LEN_FIELD_W'(1);
      oper_cycle    <= CYCLE_RESET;
      oper_base_ns  <= '0;
      oper_base_sec <= '0;
    end else begin
      swap_error <= 1'b0;
      start_done <= 1'b0;

      // Job requests
      if (enable_rise) begin
        start_pending <= 1'b1;
        start_floor   <= 1'b0;
      end else if (step && ctrl_enable) begin
        start_pending <= 1'b1;
        start_floor   <= 1'b1;
      end else if (start_retry) begin
        start_pending <= 1'b1;
        start_far     <= 1'b0;
      end
      if (swap_request) begin
        swap_armed   <= 1'b1;
        swap_ready   <= 1'b0;
        swap_pending <= 1'b1;
        swap_check   <= 1'b1;
      end else if (step && swap_armed) begin
        swap_ready   <= 1'b0;
        swap_pending <= 1'b1;
      end else if (swap_far && !earlier(now_lin, swap_retry_lin) && (job_running == JOB_NONE)) begin
        swap_far     <= 1'b0;
        swap_pending <= 1'b1;
      end

      if (phase_start) begin
        job_running <= start_pending ? JOB_START : JOB_SWAP;
        job_check   <= !start_pending && swap_check;
        if (start_pending) begin
          start_pending <= 1'b0;
        end else begin
          swap_pending <= 1'b0;
          swap_check   <= 1'b0;
        end
      end

      if (phase_done) begin
        job_running <= JOB_NONE;
        if (job_running == JOB_START) begin
          start_done <= 1'b1;
          start_far  <= phase_far;
        end else if (job_check && phase_near) begin
          swap_armed <= 1'b0;
          swap_error <= 1'b1;
        end else begin
          swap_far   <= phase_far;
          swap_ready <= !phase_far;
        end
      end

      // Swap reaches the registers
      if (swap_apply) begin
        swap_armed    <= 1'b0;
        swap_ready    <= 1'b0;
        oper_bank     <= !oper_bank;
        oper_len      <= admin_len;
        oper_cycle    <= admin_cycle;
        oper_base_ns  <= admin_base_ns;
        oper_base_sec <= admin_base_sec;
      end
      if (!ctrl_enable && !enable_rise) begin
        start_pending <= 1'b0;
        start_far     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_done) begin
      if (job_running == JOB_START) begin
        start_ref_lin   <= phase_ref_lin;
        start_first_lin <= phase_start_lin;
        start_retry_lin <= phase_ref_lin + RETRY_NS;
      end else begin
        swap_lin       <= phase_ref_lin;
        swap_start_lin <= phase_start_lin;
        swap_retry_lin <= now_lin + RETRY_NS;
      end
    end
  end

  // List RAM, two banks of 256 entries
  localparam int unsigned ENTRY_BITS = $bits(gcl_entry_t);

  logic                             ram_en;
  logic                             ram_we;
  logic       [GCL_BANK_ADDR_W-1:0] ram_addr;
  gcl_entry_t                       ram_wdata;
  gcl_entry_t                       ram_rdata;
  logic                             walk_read;
  logic                             walk_bank;
  logic       [          GCL_W-1:0] walk_idx;
  logic                             access_take;
  logic                             access_refused;
  logic                             access_read_s1;

  assign access_refused = access.write && (swap_armed || (access.bank == oper_bank));
  assign access_take = access_valid && !walk_read && !access_done && !access_read_s1;
  assign ram_en = walk_read || (access_take && !access_refused);
  assign ram_we = !walk_read && access.write;
  assign ram_addr = walk_read ? {walk_bank, walk_idx} : {access.bank, access.entry};
  assign ram_wdata = access.data;

  ptl_ram_1rw #(
      .DEPTH(2 * GCL_ENTRIES),
      .WIDTH(ENTRY_BITS)
  ) u_list_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_done    <= 1'b0;
      access_error   <= 1'b0;
      access_read_s1 <= 1'b0;
    end else begin
      access_done    <= access_read_s1 || (access_take && (access.write || access_refused));
      access_error   <= access_take && access_refused;
      access_read_s1 <= access_take && !access.write;
    end
  end

  always_ff @(posedge clk) begin
    if (access_read_s1) begin
      access_rdata <= ram_rdata;
    end
  end

  // Look-ahead walker
  typedef enum logic [2:0] {
    WALK_OFF,
    WALK_RESTART,
    WALK_READ,
    WALK_DATA,
    WALK_END,
    WALK_CUT,
    WALK_APPLY,
    WALK_WAIT
  } walk_state_e;

  walk_state_e                                              walk_state;
  logic                                                     walk_gap;
  logic                                                     walk_cut;
  logic        [         LEN_FIELD_W-1:0]                   walk_len;
  logic        [                NS_W-1:0]                   walk_cycle;
  ltime_t                                                   walk_cycle_start;
  ltime_t                                                   seg_start;
  ltime_t                                                   seg_end;
  ltime_t                                                   entry_end;
  ltime_t                                                   cycle_end;
  logic        [         NUM_CLASSES-1:0]                   seg_gates;
  gcl_op_e                                                  seg_op;
  logic        [      GCL_INTERVAL_W-1:0]                   seg_interval;
  ltime_t                                                   target;
  logic                                                     walk_room;
  logic                                                     walk_apply;
  logic                                                     swap_pending_walk;
  logic                                                     cut_found;
  logic                                                     walk_swapped;
  logic                                                     late_cut;
  ltime_t                                                   late_cut_end;
  logic                                                     walk_advance;

  // Class intervals
  logic        [         NUM_CLASSES-1:0]                   class_open;
  ltime_t      [         NUM_CLASSES-1:0]                   class_since;
  ltime_t      [         NUM_CLASSES-1:0][  SPAN_DEPTH-1:0] span_open;
  ltime_t      [         NUM_CLASSES-1:0][  SPAN_DEPTH-1:0] span_close;
  logic        [         NUM_CLASSES-1:0][SPAN_COUNT_W-1:0] span_count;
  logic        [         NUM_CLASSES-1:0]                   span_push;
  logic        [         NUM_CLASSES-1:0]                   span_pop;
  ltime_t                                                   known_until;

  // Hold FIFOs, one for the event stream and one for the present state
  logic                                                     hold_push;
  logic                                                     present_full;
  logic                                                     present_empty;
  hold_evt_t                                                present_head;
  logic                                                     event_full;
  logic                                                     event_empty;
  hold_evt_t                                                hold_new;
  // Occupancy is not needed, full and empty suffice
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(HOLD_DEPTH+1)-1:0]                   present_count;
  logic        [                     1:0]                   event_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign target = now_lin + HORIZON;
  assign restart = (step && ctrl_enable) || enable_rise || !ctrl_enable || start_retry;
  assign walk_read = (walk_state == WALK_READ);
  assign swap_pending_walk = swap_armed && swap_ready && !walk_swapped;
  assign cycle_end = walk_cycle_start + ltime_t'(walk_cycle);

  always_comb begin
    walk_room = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (class_open[c] && !seg_gates[c] && (span_count[c] == SPAN_COUNT_W'(SPAN_DEPTH))) begin
        walk_room = 1'b0;
      end
    end
    if (IS_LINK && (seg_op != GCL_OP_SET) && (present_full || event_full)) begin
      walk_room = 1'b0;
    end
  end

  assign walk_apply = (walk_state == WALK_APPLY) && walk_room && !restart;
  assign hold_push  = walk_apply && IS_LINK && (seg_op != GCL_OP_SET);
  assign hold_new   = '{hold: (seg_op == GCL_OP_HOLD), at: seg_start};

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      span_push[c] = walk_apply && class_open[c] && !seg_gates[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_OFF;
      walk_gap   <= 1'b0;
      walk_cut   <= 1'b0;
      walk_bank  <= 1'b0;
      walk_idx   <= '0;
      walk_len   <= LEN_FIELD_W'(1);
      walk_cycle <= CYCLE_RESET;
      class_open <= '0;
    end else if (restart) begin
      walk_state <= (ctrl_enable || enable_rise) ? WALK_RESTART : WALK_OFF;
      walk_cut   <= 1'b0;
      class_open <= '0;
    end else begin
      case (walk_state)
        WALK_OFF: begin
        end

        WALK_RESTART: begin
          walk_cut <= 1'b0;
          if (start_valid && !swap_unknown) begin
            walk_bank  <= oper_bank;
            walk_len   <= oper_len;
            walk_cycle <= oper_cycle;
            walk_idx   <= '0;
            if (start_far || earlier(start_ref_lin, start_first_lin)) begin
              walk_gap   <= 1'b1;
              walk_cut   <= 1'b0;
              walk_state <= WALK_APPLY;
            end else begin
              walk_gap   <= 1'b0;
              walk_state <= WALK_READ;
            end
          end
        end

        WALK_READ: walk_state <= WALK_DATA;
        WALK_DATA: walk_state <= WALK_END;
        WALK_END:  walk_state <= WALK_CUT;

        WALK_CUT: begin
          walk_cut   <= cut_found;
          walk_state <= WALK_APPLY;
        end

        WALK_APPLY: begin
          if (walk_room) begin
            class_open <= seg_gates;
            walk_state <= WALK_WAIT;
          end
        end

        WALK_WAIT: begin
          if (late_cut) begin
            walk_cut <= 1'b1;
          end else if (walk_advance) begin
            if (walk_cut) begin
              walk_bank  <= !walk_bank;
              walk_len   <= admin_len;
              walk_cycle <= admin_cycle;
              walk_idx   <= '0;
              walk_cut   <= 1'b0;
              if (earlier(swap_lin, swap_start_lin)) begin
                walk_gap   <= 1'b1;
                walk_state <= WALK_APPLY;
              end else begin
                walk_gap   <= 1'b0;
                walk_state <= WALK_READ;
              end
            end else if (walk_gap) begin
              walk_gap   <= 1'b0;
              walk_state <= WALK_READ;
            end else begin
              walk_state <= WALK_READ;
              if ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_end == cycle_end)) begin
                walk_idx <= '0;
              end else begin
                walk_idx <= walk_idx + 1'b1;
              end
            end
          end
        end

        default: walk_state <= WALK_OFF;
      endcase
    end
  end

  // Segment datapath
  always_ff @(posedge clk) begin
    case (walk_state)
      WALK_RESTART: begin
        if (start_valid && !swap_unknown) begin
          seg_gates <= '1;
          seg_op    <= GCL_OP_SET;
          if (start_far) begin
            seg_start <= start_ref_lin;
            seg_end   <= start_ref_lin + FAR_GAP_NS;
          end else if (earlier(start_ref_lin, start_first_lin)) begin
            seg_start <= start_ref_lin;
            seg_end   <= start_first_lin;
          end else begin
            seg_start        <= start_first_lin;
            walk_cycle_start <= start_first_lin;
          end
        end
      end

      WALK_DATA: begin
        seg_gates    <= ram_rdata.gates;
        seg_op       <= ram_rdata.op;
        seg_interval <= ram_rdata.interval;
      end

      // Entries run one after the other and the last one fills the cycle
      WALK_END: begin
        if ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_interval >= 32'(walk_cycle))) begin
          entry_end <= cycle_end;
        end else begin
          entry_end <= seg_start + seg_interval;
        end
      end

      // A swap already behind the walker cuts the entry at once
      WALK_CUT: begin
        if (cut_found) begin
          seg_end <= earlier(swap_lin, seg_start) ? seg_start : swap_lin;
        end else if (!earlier(cycle_end, entry_end)) begin
          seg_end <= entry_end;
        end else begin
          seg_end <= cycle_end;
        end
      end

      WALK_WAIT: begin
        if (late_cut) begin
          seg_end <= late_cut_end;
        end else if (walk_advance) begin
          seg_start <= seg_end;
          if (walk_cut) begin
            if (earlier(swap_lin, swap_start_lin)) begin
              seg_end   <= swap_start_lin;
              seg_gates <= '1;
              seg_op    <= GCL_OP_SET;
            end
            walk_cycle_start <= swap_start_lin;
          end else if (walk_gap) begin
            walk_cycle_start <= seg_end;
          end else if ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_end == cycle_end)) begin
            walk_cycle_start <= cycle_end;
          end
        end
      end

      default: begin
      end
    endcase
  end

  assign cut_found = swap_pending_walk && !earlier(
      entry_end, swap_lin
  ) && !earlier(
      cycle_end, swap_lin
  );

  // A swap that becomes known while the walker waits out a segment, a gap
  // before the first cycle included, cuts that segment here. Without this a
  // long entry or gap read before the swap was known would run straight past
  // it and the new list would never be walked.
  assign late_cut = (walk_state == WALK_WAIT) && swap_pending_walk && !walk_cut && earlier(
      swap_lin, seg_end
  );
  assign late_cut_end = earlier(swap_lin, seg_start) ? seg_start : swap_lin;
  assign walk_advance = (walk_state == WALK_WAIT) && !late_cut && !earlier(
      target, seg_end
  ) && (walk_cut || !(walk_gap && start_far)) && !swap_unknown;

  // The walker follows the new list from the cut until the registers swap,
  // and the armed swap must not cut that list again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_swapped <= 1'b0;
    end else if (restart || !swap_armed) begin
      walk_swapped <= 1'b0;
    end else if (walk_advance && walk_cut) begin
      walk_swapped <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_until <= '0;
    end else if (walk_apply) begin
      known_until <= seg_end;
    end else if (late_cut) begin
      known_until <= late_cut_end;
    end
  end

  // Class interval queues, head first
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      span_pop[c] = (span_count[c] != '0) && !earlier(now_lin, span_close[c][0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_count <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (restart) begin
          span_count[c] <= '0;
        end else begin
          span_count[c] <= span_count[c] + SPAN_COUNT_W'(span_push[c]) - SPAN_COUNT_W'(span_pop[c]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (span_pop[c]) begin
        for (int unsigned k = 0; k < SPAN_DEPTH - 1; k++) begin
          span_open[c][k]  <= span_open[c][k+1];
          span_close[c][k] <= span_close[c][k+1];
        end
      end
      for (int unsigned k = 0; k < SPAN_DEPTH; k++) begin
        if (span_push[c] && (32'(span_count[c]) - 32'(span_pop[c]) == k)) begin
          span_open[c][k]  <= class_since[c];
          span_close[c][k] <= seg_start;
        end
      end
      if (walk_apply && seg_gates[c] && !class_open[c]) begin
        class_since[c] <= seg_start;
      end
    end
  end

  // Longest open interval per class. Spans pushed in the cycle being walked
  // are kept as a running maximum and latched when the walker wraps. The
  // first wrap after a restart or a swap cut is skipped, because the class
  // states the walker starts from are not the ones the list leaves at its
  // end, so a span across the first cycle start would be seen short.
  localparam rel_t LONGEST_CAP = rel_t'(LONGEST_CAP_NS);

  logic                   cycle_wrap;
  logic                   figure_reset;
  logic [            1:0] wraps_seen;
  logic [NUM_CLASSES-1:0] cycle_closed;
  rel_t [NUM_CLASSES-1:0] cycle_longest;
  rel_t [NUM_CLASSES-1:0] span_length;

  assign cycle_wrap = walk_advance && !walk_cut && !walk_gap
                      && ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_end == cycle_end));
  assign figure_reset = restart || (walk_advance && walk_cut);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      automatic ltime_t length = seg_start - class_since[c];
      span_length[c] = (length >= ltime_t'(LONGEST_CAP)) ? LONGEST_CAP : rel_t'(length);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wraps_seen    <= '0;
      cycle_closed  <= '0;
      cycle_longest <= '0;
      class_longest <= '0;
    end else if (figure_reset) begin
      wraps_seen    <= '0;
      cycle_closed  <= '0;
      cycle_longest <= '0;
    end else if (cycle_wrap) begin
      if (wraps_seen != 2'd2) wraps_seen <= wraps_seen + 1'b1;
      cycle_closed  <= '0;
      cycle_longest <= '0;
      if (wraps_seen != '0) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (cycle_closed[c]) begin
            class_longest[c] <= cycle_longest[c];
          end else begin
            class_longest[c] <= class_open[c] ? LONGEST_CAP : '0;
          end
        end
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (span_push[c]) begin
          cycle_closed[c] <= 1'b1;
          if (span_length[c] > cycle_longest[c]) cycle_longest[c] <= span_length[c];
        end
      end
    end
  end

  // Hidden while a swap is armed, so the old list's figure is never used
  // for a copy the new list may fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_known <= 1'b0;
    end else begin
      longest_known <= (wraps_seen == 2'd2) && !figure_reset && !swap_armed;
    end
  end

  // Scheduler view, one cycle behind now
  logic running;
  assign running = (walk_state != WALK_OFF) && (walk_state != WALK_RESTART);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated     <= 1'b0;
      open_now  <= '1;
      class_win <= '0;
    end else begin
      gated <= ctrl_enable;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        class_win[c] <= '0;
        if (!running) begin
          open_now[c] <= !ctrl_enable;
        end else if (span_count[c] != '0) begin
          open_now[c] <= !earlier(now_lin, span_open[c][0]) && earlier(now_lin, span_close[c][0]);
        end else begin
          open_now[c] <= class_open[c] && !earlier(now_lin, class_since[c]) &&
              earlier(now_lin, known_until);
        end
        if (running) begin
          if (span_count[c] != '0) begin
            class_win[c].first <= '{
                valid: 1'b1,
                open: rel_of(span_open[c][0], now_lin),
                close: rel_of(span_close[c][0], now_lin),
                endless: 1'b0
            };
          end else if (class_open[c]) begin
            class_win[c].first <= '{
                valid: 1'b1,
                open: rel_of(class_since[c], now_lin),
                close: rel_of(known_until, now_lin),
                endless: 1'b1
            };
          end
          if (span_count[c] >= SPAN_COUNT_W'(2)) begin
            class_win[c].second <= '{
                valid: 1'b1,
                open: rel_of(span_open[c][1], now_lin),
                close: rel_of(span_close[c][1], now_lin),
                endless: 1'b0
            };
          end else if ((span_count[c] == SPAN_COUNT_W'(1)) && class_open[c]) begin
            class_win[c].second <= '{
                valid: 1'b1,
                open: rel_of(class_since[c], now_lin),
                close: rel_of(known_until, now_lin),
                endless: 1'b1
            };
          end
        end
      end
    end
  end

  // Hold and release
  ptl_fifo #(
      .WIDTH($bits(hold_evt_t)),
      .DEPTH(HOLD_DEPTH)
  ) u_present_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hold_push),
      .push_data(hold_new),
      .full     (present_full),
      .pop      (!present_empty && !earlier(now_lin, present_head.at)),
      .pop_data (present_head),
      .empty    (present_empty),
      .count    (present_count)
  );

  ptl_fifo #(
      .WIDTH($bits(hold_evt_t)),
      .DEPTH(2)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hold_push),
      .push_data(hold_new),
      .full     (event_full),
      .pop      (hold_evt_ready && !event_empty),
      .pop_data (hold_evt),
      .empty    (event_empty),
      .count    (event_count)
  );

  assign hold_evt_valid = !event_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_now <= 1'b0;
    end else if (!ctrl_enable) begin
      hold_now <= 1'b0;
    end else if (!present_empty && !earlier(now_lin, present_head.at)) begin
      hold_now <= present_head.hold;
    end
  end

endmodule
