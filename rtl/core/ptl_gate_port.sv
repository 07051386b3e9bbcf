// Gate control of one network port: its registers, list RAM and swap, the
// start jobs that place a list on local time, and the hold state of a link.
// The look-ahead walker reads the operating list ahead of local time and
// gives the scheduler the open intervals of every class, so the scheduler
// never searches the list. Hold and release entries leave as time-tagged
// events and set the present hold state at their time.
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
  // A far list start or swap is looked at again after this long
  localparam ltime_t RETRY_NS = ltime_t'(32'd1 << 29);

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

  // Look-ahead walker
  assign restart = (step && ctrl_enable) || enable_rise || !ctrl_enable || start_retry;

  ptl_gate_walk #(
      .IS_LINK       (IS_LINK),
      .HORIZON_NS    (HORIZON_NS),
      .SPAN_DEPTH    (SPAN_DEPTH),
      .LONGEST_CAP_NS(LONGEST_CAP_NS),
      .LEN_FIELD_W   (LEN_FIELD_W)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_lin        (now_lin),
      .restart        (restart),
      .enable         (ctrl_enable),
      .enable_rise    (enable_rise),
      .start_valid    (start_valid),
      .start_far      (start_far),
      .start_ref_lin  (start_ref_lin),
      .start_first_lin(start_first_lin),
      .oper_bank      (oper_bank),
      .oper_len       (oper_len),
      .oper_cycle     (oper_cycle),
      .admin_len      (admin_len),
      .admin_cycle    (admin_cycle),
      .swap_armed     (swap_armed),
      .swap_ready     (swap_ready),
      .swap_unknown   (swap_unknown),
      .swap_lin       (swap_lin),
      .swap_start_lin (swap_start_lin),
      .walk_read      (walk_read),
      .walk_bank      (walk_bank),
      .walk_idx       (walk_idx),
      .ram_rdata      (ram_rdata),
      .hold_full      (present_full || event_full),
      .hold_push      (hold_push),
      .hold_new       (hold_new),
      .open_now       (open_now),
      .class_win      (class_win),
      .longest_known  (longest_known),
      .class_longest  (class_longest)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated <= 1'b0;
    end else begin
      gated <= ctrl_enable;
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
