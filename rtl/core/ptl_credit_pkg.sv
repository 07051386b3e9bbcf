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

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [LINK_W-1:0] link_t;

  // Flags of one pair update that the error report needs
  typedef struct packed {
    logic   over;
    logic   under;
    class_t tclass;
  } credit_err_t;

  function automatic pair_t pair_of(input link_t link, input class_t tclass);
    return pair_t'({link, tclass});
  endfunction

endpackage
