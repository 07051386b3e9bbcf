// Truncated count of the host frames that a reset of the host domain loses
// before the ingress has read their metadata word. The host port toggles a
// flag for every first beat it takes, and we keep the number of frames taken
// whose metadata word is still unread, which goes out as a statistics event
// ahead of the port's own events. A frame whose metadata word was read is
// counted by the ingress instead.
module ptl_host_loss
  import ptl_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 4,
    // Room for the frames of a 32-word crossing, two words each at least
    parameter int unsigned UNREAD_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Toggle of the host clock domain
    input logic port_taken,
    input logic port_up,

    // Ingress crossing as the ingress reads it
    input logic   xing_ingress_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the start flag is needed
    input xword_t xing_ingress_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   ingress_xing_ready,

    // Port events from the crossing, and on to the event hub
    input  logic      xing_evt_valid,
    input  port_evt_t xing_evt,
    output logic      xing_evt_ready,
    output logic      loss_evt_valid,
    output port_evt_t loss_evt,
    input  logic      loss_evt_ready
);

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_LAST = SETTLE_W'(SETTLE_CYCLES - 1);
  localparam logic [SETTLE_W-1:0] SETTLE_DONE = SETTLE_W'(SETTLE_CYCLES);
  localparam int unsigned LOST_W = UNREAD_W + 1;

  // Frames taken and frames whose metadata word was read
  logic                taken_sync;
  logic                taken_seen;
  logic                started;
  logic                opened;
  logic [UNREAD_W-1:0] unread;
  logic [UNREAD_W-1:0] unread_next;

  ptl_sync taken_sync_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (port_taken),
      .q    (taken_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_seen <= 1'b0;
    end else begin
      taken_seen <= taken_sync;
    end
  end

  assign started = (taken_sync != taken_seen);
  assign opened = xing_ingress_valid && ingress_xing_ready && xing_ingress_word.sof;
  assign unread_next = unread + UNREAD_W'(started) - UNREAD_W'(opened);

  // Count point after the port goes down.
  // The toggle and the port's up flag cross in separate synchronizers, so
  // the last toggle before a reset may arrive a clock after the port is seen
  // down. We therefore count once, SETTLE_CYCLES clocks into the down time.
  // No metadata word is read while the port is down, and the port takes no
  // frame until five host clocks after its reset began (release, core-up
  // synchronizer, accept enable), well after the count. A toggle that comes
  // after the count is therefore a new frame and waits for its metadata word.
  logic [SETTLE_W-1:0] down_count;
  logic                settle;

  assign settle = !port_up && (down_count == SETTLE_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_count <= '0;
    end else if (port_up) begin
      down_count <= '0;
    end else if (down_count != SETTLE_DONE) begin
      down_count <= down_count + 1'b1;
    end
  end

  // Unread frames and the count waiting to go out
  logic      [LOST_W-1:0] lost;
  logic                   count_valid;
  logic                   count_take;
  port_evt_t              count_evt;

  assign count_valid = (lost != '0);
  assign count_take  = count_valid && loss_evt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread <= '0;
      lost   <= '0;
    end else begin
      unread <= settle ? '0 : unread_next;
      lost   <= (count_take ? '0 : lost) + (settle ? LOST_W'(unread_next) : '0);
    end
  end

  always_comb begin
    count_evt       = '0;
    count_evt.kind  = EVT_STAT;
    count_evt.code  = 8'(STATS_DROP_BASE + DROP_TRUNCATED);
    count_evt.value = 32'(lost);
  end

  // Count ahead of the port's own events
  assign loss_evt_valid = count_valid || xing_evt_valid;
  assign loss_evt       = count_valid ? count_evt : xing_evt;
  assign xing_evt_ready = loss_evt_ready && !count_valid;

endmodule
