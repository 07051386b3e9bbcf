// Preemption hold of one link, applied at the time tag of each hold or
// release event. Events come in tag order and wait in a short queue until the
// port's local time, moved on by the transmitter's start lead, reaches their
// tag, so the wire follows the gate list. An event that repeats the state
// before it is dropped, and a full queue closes the last release gap, which
// only ever holds the link longer. The time left before the next hold tells
// the transmitter whether a replayed link frame still fits in front of it.
module ptl_link_hold
  import ptl_pkg::*;
#(
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned ROOM_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic   flush,
    input ctime_t port_local_ctime,

    input logic   evt_valid,
    input logic   evt_hold,
    input ctime_t evt_time,

    output logic              hold,
    output logic [ROOM_W-1:0] hold_room
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  // Start word reaches the PCS three link clocks after the start decision
  localparam int unsigned START_LEAD_NS = 19;
  // Compact time covers four seconds, and a tag is due once it is less than
  // two seconds old
  localparam logic [32:0] WRAP_NS = 33'd4_000_000_000;
  localparam logic [32:0] HALF_WRAP_NS = 33'd2_000_000_000;
  // The room is registered, so it is a clock old when used
  localparam logic [32:0] ROOM_STALE_NS = 33'd7;
  localparam logic [32:0] ROOM_MAX_NS = 33'((1 << ROOM_W) - 1);

  typedef struct packed {
    logic   hold;
    ctime_t at;
  } change_t;

  function automatic logic [32:0] linear_of(input ctime_t ctime);
    logic [32:0] seconds;
    case (ctime[31:30])
      2'd0:    seconds = 33'd0;
      2'd1:    seconds = 33'd1_000_000_000;
      2'd2:    seconds = 33'd2_000_000_000;
      default: seconds = 33'd3_000_000_000;
    endcase
    return seconds + 33'(ctime[29:0]);
  endfunction

  change_t [  DEPTH-1:0] queue;
  logic    [  PTR_W-1:0] head;
  logic    [COUNT_W-1:0] count;

  // Head due
  logic    [       32:0] now_linear;
  logic    [       32:0] head_linear;
  logic    [       32:0] age;
  logic                  pop;

  assign now_linear  = linear_of(port_local_ctime) + 33'(START_LEAD_NS);
  assign head_linear = linear_of(queue[head].at);
  assign age = (now_linear >= head_linear) ? now_linear - head_linear :
                                             now_linear + WRAP_NS - head_linear;
  assign pop = (count != '0) && (age < HALF_WRAP_NS);

  // New event after this clock's pop
  logic [COUNT_W-1:0] count_left;
  logic [  PTR_W-1:0] head_next;
  logic [  PTR_W-1:0] tail;
  logic [  PTR_W-1:0] before_tail;
  logic               hold_next;
  logic               last_state;
  logic               repeat_state;
  logic               full;

  assign count_left   = count - COUNT_W'(pop);
  assign head_next    = head + PTR_W'(pop);
  assign tail         = head + PTR_W'(count - 1'b1);
  assign before_tail  = head + PTR_W'(count - 2'd2);
  assign hold_next    = pop ? queue[head].hold : hold;
  assign last_state   = (count_left != '0) ? queue[tail].hold : hold_next;
  assign repeat_state = (evt_hold == last_state);
  assign full         = (count_left == COUNT_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold  <= 1'b0;
      head  <= '0;
      count <= '0;
    end else if (flush) begin
      hold  <= 1'b0;
      head  <= '0;
      count <= '0;
    end else begin
      hold <= hold_next;
      head <= head_next;
      if (evt_valid && !repeat_state && full) begin
        count <= count_left - 1'b1;
      end else if (evt_valid && !repeat_state) begin
        count <= count_left + 1'b1;
      end else begin
        count <= count_left;
      end
    end
  end

  // Room before the next hold not yet in effect. Behind a release at the head
  // that is the entry after it, so the room is ready when the release applies.
  logic [PTR_W-1:0] next_hold_at;
  logic             next_hold_valid;
  logic [     32:0] next_hold_linear;
  logic [     32:0] next_hold_gap;

  always_comb begin
    next_hold_at    = head;
    next_hold_valid = 1'b0;
    if (count != '0) begin
      if (queue[head].hold) begin
        next_hold_valid = 1'b1;
      end else begin
        next_hold_at    = head + 1'b1;
        next_hold_valid = (count > COUNT_W'(1));
      end
    end
  end

  assign next_hold_linear = linear_of(queue[next_hold_at].at);
  assign next_hold_gap = (next_hold_linear >= now_linear) ? next_hold_linear - now_linear :
                                                            next_hold_linear + WRAP_NS - now_linear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_room <= '1;
    end else if (flush || !next_hold_valid || (next_hold_gap >= HALF_WRAP_NS)) begin
      hold_room <= '1;
    end else if (next_hold_gap <= ROOM_STALE_NS) begin
      hold_room <= '0;
    end else if (next_hold_gap - ROOM_STALE_NS >= ROOM_MAX_NS) begin
      hold_room <= '1;
    end else begin
      hold_room <= ROOM_W'(next_hold_gap - ROOM_STALE_NS);
    end
  end

  // A full queue ends in a hold when a release arrives, and in a release when
  // a hold arrives. Either way the last release and the hold after it go.
  always_ff @(posedge clk) begin
    if (evt_valid && !repeat_state) begin
      if (!full) begin
        queue[head+PTR_W'(count)] <= '{hold: evt_hold, at: evt_time};
      end else if (!evt_hold) begin
        queue[before_tail] <= '{hold: evt_hold, at: evt_time};
      end
    end
  end

endmodule
