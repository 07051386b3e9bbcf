// Buffer manager state formats and check widths
package ptl_bufmgr_pkg;

  import ptl_pkg::*;

  // Check bits added by ptl_secded_enc for a given data width
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned hamming_w;
    if (data_w <= 1) hamming_w = 2;
    else if (data_w <= 4) hamming_w = 3;
    else if (data_w <= 11) hamming_w = 4;
    else if (data_w <= 26) hamming_w = 5;
    else if (data_w <= 57) hamming_w = 6;
    else if (data_w <= 120) hamming_w = 7;
    else if (data_w <= 247) hamming_w = 8;
    else hamming_w = 9;
    return hamming_w + 1;
  endfunction

  localparam int unsigned LANE_CODE_W = WORD_BITS + secded_check_w(WORD_BITS);
  localparam int unsigned LANES_PER_BEAT = BEAT_BITS / WORD_BITS;
  localparam int unsigned BEAT_CODE_W = LANES_PER_BEAT * LANE_CODE_W;
  localparam int unsigned CELL_CODE_W = CELL_W + secded_check_w(CELL_W);

  // Cell owner, written when a cell joins a frame and cleared by the free walk
  typedef struct packed {
    logic             allocated;
    cell_t            head;
    logic [GEN_W-1:0] gen;
  } owner_t;

  localparam int unsigned OWNER_CODE_W = $bits(owner_t) + secded_check_w($bits(owner_t));

  // Frame state by head cell
  typedef struct packed {
    logic                  quarantined;
    logic                  building;
    logic                  freeing;
    logic [REFCNT_W-1:0]   refcount;
    logic [GEN_W-1:0]      gen;
    logic [CELL_CNT_W-1:0] cells;
    port_t                 in_port;
    class_t                tclass;
  } frame_state_t;

  localparam int unsigned FRAME_CODE_W = $bits(
      frame_state_t
  ) + secded_check_w(
      $bits(frame_state_t)
  );

  // Free walk job, a whole frame or one leaked cell
  typedef struct packed {
    cell_t                 head;
    logic [GEN_W-1:0]      gen;
    logic [CELL_CNT_W-1:0] cells;
    port_t                 in_port;
    class_t                tclass;
    logic                  leak;
  } walk_job_t;

  // Frame state pipeline operations
  typedef enum logic [1:0] {
    FOP_FIRST = 2'd0,
    FOP_REF   = 2'd1,
    FOP_REL   = 2'd2,
    FOP_AUDIT = 2'd3
  } frame_op_e;

  typedef struct packed {
    frame_op_e             op;
    cell_t                 head;
    logic [GEN_W-1:0]      gen;
    logic [REFCNT_W-1:0]   count;
    logic [CELL_CNT_W-1:0] cells;
    port_t                 in_port;
    class_t                tclass;
    cell_t                 swept;
    logic                  allocated;
    logic                  owner_fatal;
    logic                  parity;
  } frame_op_t;

endpackage
