// Checker for the look-ahead walker of a port gate unit
module ptl_gate_walk_chk (
    input logic clk,
    input logic rst_n,
    input logic walk_advance,
    input logic walk_cut,
    input logic walk_bank,
    input logic walk_swapped,
    input logic oper_bank,
    input logic swap_armed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A cut moves the walker from the operating bank to the admin bank, once
  // for each armed swap
  cut_from_operating_bank :
  assert property (walk_advance && walk_cut |-> swap_armed && (walk_bank == oper_bank))
  else
    $error(
        "ptl_gate_walk_chk: swap cut taken on bank %0d, operating bank %0d", walk_bank, oper_bank
    );

  single_cut_per_swap :
  assert property (walk_advance && walk_cut |-> !walk_swapped)
  else $error("ptl_gate_walk_chk: walker cut twice for one swap");

endmodule

bind ptl_gate_walk ptl_gate_walk_chk gate_walk_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .walk_advance(walk_advance),
    .walk_cut    (walk_cut),
    .walk_bank   (walk_bank),
    .walk_swapped(walk_swapped),
    .oper_bank   (oper_bank),
    .swap_armed  (swap_armed)
);
