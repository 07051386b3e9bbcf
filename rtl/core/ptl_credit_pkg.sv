// Credit manager numbering and counter types
package ptl_credit_pkg;
  import ptl_pkg::*;

  // Counters are kept per (link, class) pair, numbered {link, class} as in
  // the credit window index
  localparam int unsigned NUM_PAIRS = NUM_LINKS * NUM_CLASSES;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam int unsigned LINK_W = $clog2(NUM_LINKS);
  localparam int unsigned USE_W = CELL_W + 1;
  localparam int unsigned WINDOW_W = 14;
  localparam int unsigned FANOUT_W = 4;
  localparam int unsigned PROMISE_DESC_W = CREDIT_W + FANOUT_W;

  // Sums over the pairs of one link and over all links
  localparam int unsigned LINK_SUM_W = CREDIT_W + CLASS_W + 4;
  localparam int unsigned TOTAL_SUM_W = LINK_SUM_W + LINK_W;

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [LINK_W-1:0] link_t;
  typedef logic [FANOUT_W-1:0] fanout_t;
  typedef logic [PROMISE_DESC_W-1:0] promise_desc_t;

  // Floors of one long packet. A grant past a class's floor leaves the
  // guard in the shared pool: 14 cells per link between its check and its
  // contexts, 30 cells of the longest frame freed before its free reaches
  // the cells in use, and 8 cells returned while the unused floors are
  // summed.
  localparam int unsigned FLOOR_DESC_W = 9;
  localparam int unsigned FLOOR_GUARD = 14 * NUM_LINKS + 30 + 8;
  localparam int unsigned CELL_COMMIT_LIMIT = NUM_CELLS - POOL_CELL_MARGIN;
  localparam int unsigned DESC_COMMIT_LIMIT = NUM_DESC - GRANT_DESC_RESERVE;

  // Flags of one pair update that the error report needs
  typedef struct packed {
    logic   over;
    logic   under;
    class_t tclass;
  } credit_err_t;

  // Credit commitments past what the buffer holds at idle
  typedef struct packed {
    logic fanout_zero;
    logic desc_over;
    logic cells_over;
  } config_flags_t;

  function automatic pair_t pair_of(input link_t link, input class_t tclass);
    return pair_t'({link, tclass});
  endfunction

  function automatic logic [USE_W-1:0] floor_cells(input logic [USE_W-1:0] reserve);
    return (reserve > USE_W'(LONG_PACKET_CELLS)) ? reserve : USE_W'(LONG_PACKET_CELLS);
  endfunction

  function automatic logic [FLOOR_DESC_W-1:0] floor_desc(input fanout_t fanout);
    return FLOOR_DESC_W'(LONG_PACKET_CELLS) * FLOOR_DESC_W'(fanout);
  endfunction

endpackage
