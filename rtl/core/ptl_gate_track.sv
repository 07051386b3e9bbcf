// Start tracking of one egress context. Every gated dispatch is recorded
// with its projected start, and the port's started and miss reports, which
// come back in dispatch order, are matched against the records. A frame that
// started late pushes the context's projection later by its lateness, and a
// frame that missed its window and was not sent pulls it back by the part of
// its wire time still ahead. Lateness already passed on for an earlier frame
// is not counted again.
module ptl_gate_track
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    // Reports further off than this do not belong to the record and are
    // ignored
    parameter int unsigned LATE_LIMIT_NS = 65536,
    // Lateness within the rounding of windows and reports is left alone
    parameter int unsigned LATE_MIN_NS = 16
) (
    input logic clk,
    input logic rst_n,

    input ltime_t        now_lin,
    input logic   [31:0] now_ctime_ns,

    input logic          record_valid,
    input class_t        record_class,
    // Records left after a put-back belong to copies that never started
    input logic          flush,
    input ltime_t        record_start,
    input logic   [15:0] record_wire_ns,

    // Kind, class and time are what a report needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      evt_valid,
    input port_evt_t evt,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      shift_valid,
    output logic signed [LTIME_W-1:0] shift_ns,
    input  logic                      shift_taken
);

  localparam logic [32:0] CTIME_WRAP = 33'd4_000_000_000;
  localparam logic signed [33:0] HALF_WRAP = 34'sd2_000_000_000;

  typedef struct packed {
    class_t      tclass;
    ltime_t      start;
    ltime_t      shifted;
    logic [15:0] wire_ns;
  } record_t;

  // Shift passed on so far, modulo 2^32
  ltime_t  shift_total;
  record_t record_new;
  record_t head;
  logic    empty;
  logic    full;
  logic    evt_timing;
  logic    take;
  logic    drop;

  assign record_new = '{
          tclass: record_class,
          start: record_start,
          shifted: shift_total,
          wire_ns: record_wire_ns
      };
  // A full record FIFO loses the record, and the reports then fall out of
  // step until the class check or the limit rejects them
  logic [$clog2(DEPTH+1)-1:0] count;
  logic [$clog2(DEPTH+1)-1:0] drop_left;

  assign evt_timing = evt_valid && (evt.kind inside {EVT_STARTED, EVT_MISS});
  assign drop = (drop_left != '0) && !empty;
  assign take = evt_timing && !empty && !drop;

  // Records present at a flush are dropped one a cycle, and records of later
  // dispatches stay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_left <= '0;
    end else if (flush) begin
      drop_left <= count;
    end else if (drop) begin
      drop_left <= drop_left - 1'b1;
    end else if (empty) begin
      drop_left <= '0;
    end
  end

  ptl_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_valid && !full),
      .push_data(record_new),
      .full     (full),
      .pop      (take || drop),
      .pop_data (head),
      .empty    (empty),
      .count    (count)
  );

  // Stage 1: report time and expected start against the same now
  logic          valid_s1;
  logic          started_s1;
  logic          match_s1;
  logic   [32:0] report_s1;
  logic   [32:0] now_s1;
  ltime_t        behind_s1;
  logic   [15:0] wire_s1;

  function automatic logic [32:0] ctime_total(input logic [31:0] ctime);
    logic [32:0] seconds;
    case (ctime[31:30])
      2'd0: seconds = 33'd0;
      2'd1: seconds = 33'd1_000_000_000;
      2'd2: seconds = 33'd2_000_000_000;
      default: seconds = 33'd3_000_000_000;
    endcase
    return seconds + 33'(ctime[29:0]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      started_s1 <= (evt.kind == EVT_STARTED);
      match_s1   <= (evt.tclass == head.tclass);
      report_s1  <= ctime_total(evt.value);
      now_s1     <= ctime_total(now_ctime_ns);
      behind_s1  <= now_lin - head.start - (shift_total - head.shifted);
      wire_s1    <= head.wire_ns;
    end
  end

  // Stage 2: report minus now, folded into one wrap of the compact time
  logic               valid_s2;
  logic               started_s2;
  logic               match_s2;
  ltime_t             offset_s2;
  ltime_t             behind_s2;
  logic        [15:0] wire_s2;
  logic signed [33:0] offset;

  always_comb begin
    offset = $signed({1'b0, report_s1}) - $signed({1'b0, now_s1});
    if (offset > HALF_WRAP) begin
      offset = offset - $signed({1'b0, CTIME_WRAP});
    end else if (offset < -HALF_WRAP) begin
      offset = offset + $signed({1'b0, CTIME_WRAP});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      started_s2 <= started_s1;
      match_s2   <= match_s1;
      offset_s2  <= ltime_t'(offset);
      behind_s2  <= behind_s1;
      wire_s2    <= wire_s1;
    end
  end

  // Stage 3: lateness, and the shift handed to the scheduler
  ltime_t late;
  logic   late_ok;
  ltime_t remaining;
  ltime_t unused;

  // A missed frame gives back only the part of its projected time that is
  // still ahead, since the projection has already run past the rest
  assign remaining = LTIME_W'(wire_s2) - behind_s2;
  always_comb begin
    if (behind_s2[LTIME_W-1]) begin
      unused = LTIME_W'(wire_s2);
    end else if (remaining[LTIME_W-1]) begin
      unused = '0;
    end else begin
      unused = remaining;
    end
  end

  assign late = behind_s2 + offset_s2;
  assign late_ok = !late[LTIME_W-1] && (late > ltime_t'(LATE_MIN_NS))
                   && (late < ltime_t'(LATE_LIMIT_NS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
      shift_ns    <= '0;
      shift_total <= '0;
    end else begin
      if (shift_taken) begin
        shift_valid <= 1'b0;
        shift_ns    <= '0;
      end
      if (valid_s2 && match_s2) begin
        if (started_s2 && late_ok) begin
          shift_valid <= 1'b1;
          shift_ns    <= (shift_taken ? '0 : shift_ns) + $signed(late);
          shift_total <= shift_total + late;
        end else if (!started_s2 && (unused != '0)) begin
          shift_valid <= 1'b1;
          shift_ns    <= (shift_taken ? '0 : shift_ns) - $signed(unused);
          shift_total <= shift_total - unused;
        end
      end
    end
  end

endmodule
