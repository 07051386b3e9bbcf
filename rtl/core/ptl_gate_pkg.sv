// Gate control list and shaper types shared by the scheduler units
package ptl_gate_pkg;
  import ptl_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Local time as a free-running nanosecond count, compared modulo 2^32
  localparam int unsigned LTIME_W = 32;
  typedef logic [LTIME_W-1:0] ltime_t;

  // Times relative to now, saturated at REL_MAX
  localparam int unsigned REL_W = 15;
  typedef logic [REL_W-1:0] rel_t;
  localparam rel_t REL_MAX = '1;

  localparam int unsigned GCL_INTERVAL_W = 32;
  localparam int unsigned GCL_BANK_ADDR_W = 9;

  typedef enum logic [1:0] {
    GCL_OP_SET     = 2'd0,
    GCL_OP_HOLD    = 2'd1,
    GCL_OP_RELEASE = 2'd2
  } gcl_op_e;

  typedef struct packed {
    logic [NUM_CLASSES-1:0]    gates;
    gcl_op_e                   op;
    logic [GCL_INTERVAL_W-1:0] interval;
  } gcl_entry_t;

  // One open interval of a class gate, relative to now. An endless one is
  // still open where the walker's reach ends.
  typedef struct packed {
    logic valid;
    rel_t open;
    rel_t close;
    logic endless;
  } gate_span_t;

  // The two open intervals a frame of the class can use next
  typedef struct packed {
    gate_span_t first;
    gate_span_t second;
  } class_win_t;

  // Table window access forwarded to one port
  typedef struct packed {
    logic             write;
    logic             bank;
    logic [GCL_W-1:0] entry;
    gcl_entry_t       data;
  } gcl_access_t;

  // Hold or release with the local time it takes effect
  typedef struct packed {
    logic   hold;
    ltime_t at;
  } hold_evt_t;

  // Shaper charge of one dispatched frame
  typedef struct packed {
    queue_t      qid;
    logic [15:0] wire_bits;
    logic [15:0] wire_ns;
    logic [15:0] start_ns;
  } cbs_charge_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
