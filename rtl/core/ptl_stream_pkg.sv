// Stream filter, meter and FRER tables and the per-frame stream verdict
package ptl_stream_pkg;
  import ptl_pkg::*;

  // Each unit uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned SDU_W = 11;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned SIZE_W = 24;
  // Buckets count bytes with four fraction bits, as the rates do
  localparam int unsigned RATE_FRAC_W = 4;
  localparam int unsigned BUCKET_W = SIZE_W + RATE_FRAC_W;
  localparam int unsigned ELAPSED_W = 20;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned HISTORY_W = 32;
  localparam int unsigned HISTORY_LEN_W = 6;
  localparam int unsigned SEQ_W = 16;

  typedef logic [METER_W-1:0] meter_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // Outcome of the recovery window for one frame
  typedef enum logic [2:0] {
    RESULT_PASS_FIRST,
    RESULT_PASS_NEW,
    RESULT_PASS_LATE,
    RESULT_ROGUE,
    RESULT_DUPLICATE,
    RESULT_OUT_OF_ORDER,
    RESULT_NONE
  } frer_result_e;

  // Travels beside commit_t from the stream filter to admission. A frame
  // with early_drop set is dropped at admission for a reason that comes
  // before the stream checks, and the stream units leave it alone. With
  // rtag_set the copies to uplinks carry rtag_seq and the others no R-tag.
  typedef struct packed {
    logic         early_drop;
    drop_reason_e reason;
    logic         stream_valid;
    stream_t      stream;
    logic         rtag_set;
    seq_t         rtag_seq;
  } stream_side_t;

  typedef struct packed {
    logic [SDU_W-1:0] max_sdu;
    meter_t           meter;
    logic             drop_yellow;
    logic             meter_enable;
    logic             gate_open;
    logic             block;
    logic             enable;
  } filter_entry_t;

  typedef struct packed {
    logic [TIME_W-1:0]   last_us;
    logic [BUCKET_W-1:0] excess;
    logic [BUCKET_W-1:0] committed;
    logic [SIZE_W-1:0]   ebs;
    logic [RATE_W-1:0]   eir;
    logic [SIZE_W-1:0]   cbs;
    logic [RATE_W-1:0]   cir;
  } meter_entry_t;

  typedef struct packed {
    logic [15:0]              led_period_ms;
    logic [15:0]              led_threshold;
    logic [15:0]              reset_timeout_us;
    logic [HISTORY_LEN_W-1:0] history_len;
    logic                     led_enable;
    logic                     in_order;
    logic                     recovery;
    logic                     generation;
  } stream_cfg_t;

  typedef struct packed {
    logic [TIME_W-1:0]    led_start_ms;
    logic [15:0]          led_discarded;
    logic [15:0]          led_passed;
    logic [TIME_W-1:0]    last_pass_us;
    logic [HISTORY_W-1:0] history;
    seq_t                 recovery_seq;
    logic                 recovery_valid;
    seq_t                 generation_seq;
  } stream_state_t;

  typedef struct packed {
    stream_cfg_t   cfg;
    stream_state_t state;
  } stream_entry_t;

  // Per-stream counters, index 0x1000 + 16 * stream + offset
  localparam logic [15:0] STREAM_COUNT_BASE = 16'h1000;
  localparam logic [3:0] COUNT_MATCHED = 4'd0;
  localparam logic [3:0] COUNT_PASSED = 4'd1;
  localparam logic [3:0] COUNT_YELLOW = 4'd6;
  localparam logic [3:0] COUNT_LOST = 4'd10;
  localparam logic [3:0] COUNT_RESETS = 4'd11;
  localparam logic [3:0] COUNT_LATENT = 4'd12;

  typedef struct packed {
    stream_t stream;
    logic    matched;
    logic    yellow;
  } psfp_count_t;

  typedef struct packed {
    stream_t     stream;
    logic        passed;
    logic [15:0] lost;
    logic        reset;
    logic        latent;
  } frer_count_t;

  function automatic logic [15:0] stream_count_index(input stream_t stream,
                                                     input logic [3:0] offset);
    return STREAM_COUNT_BASE + 16'({stream, offset});
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
