// Sums of the credit grants over all (link, class) pairs. Each sum is taken
// per link in one register stage and over the links in a second, so every
// output is two cycles behind the counts. The promise sums feed admission,
// the unused floors and descriptor floors feed the grant shares, and the
// commitments are checked against what the buffer holds at idle.
module ptl_credit_sums
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [NUM_LINKS-1:0][NUM_CLASSES-1:0]            cfg_hold,
    input fanout_t    [NUM_LINKS-1:0][NUM_CLASSES-1:0]            cfg_fanout,
    // Only the reservations of the thresholds count here
    /* verilator lint_off UNUSEDSIGNAL */
    input threshold_t [NUM_PAIRS-1:0]                             cfg_threshold,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_PAIRS-1:0][                 USE_W-1:0] in_use,
    input credit_t    [NUM_PAIRS-1:0]                             outstanding,
    input credit_t    [NUM_PAIRS-1:0]                             promise_cells,
    input promise_desc_t [NUM_PAIRS-1:0]                          promise_desc,

    output logic          [TOTAL_SUM_W-1:0] cells_total_s2,
    output logic          [TOTAL_SUM_W-1:0] desc_total_s2,
    output logic          [TOTAL_SUM_W-1:0] unused_total_s2,
    output logic          [TOTAL_SUM_W-1:0] floor_desc_total_s2,
    output config_flags_t                   config_flags_s3
);

  typedef logic [LINK_SUM_W-1:0] link_sum_t;

  typedef struct packed {
    link_sum_t cells;
    link_sum_t desc;
    link_sum_t unused;
    link_sum_t floor_desc;
    link_sum_t commit_cells;
    link_sum_t commit_desc;
    logic      fanout_zero;
  } link_sums_t;

  link_sums_t [NUM_LINKS-1:0] link_s1;

  // Per link. A hold class commits its floor or its cells in use and
  // outstanding, whichever is more, and a class that is no longer a hold
  // class commits the promise it still holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_s1 <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        link_sums_t sums;
        sums = '0;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          int unsigned k;
          link_sum_t   used;
          link_sum_t   floor;
          link_sum_t   floor_d;
          link_sum_t   promise_d;
          k         = l * NUM_CLASSES + c;
          used      = LINK_SUM_W'(in_use[k]) + LINK_SUM_W'(outstanding[k]);
          floor     = LINK_SUM_W'(floor_cells(cfg_threshold[k].reserve));
          floor_d   = LINK_SUM_W'(floor_desc(cfg_fanout[l][c]));
          promise_d = LINK_SUM_W'(promise_desc[k]);
          sums.cells = sums.cells + LINK_SUM_W'(promise_cells[k]);
          sums.desc  = sums.desc + promise_d;
          if (cfg_hold[l][c]) begin
            if (floor > used) sums.unused = sums.unused + (floor - used);
            sums.floor_desc   = sums.floor_desc + floor_d;
            sums.commit_cells = sums.commit_cells + ((used > floor) ? used : floor);
            sums.commit_desc  = sums.commit_desc + ((promise_d > floor_d) ? promise_d : floor_d);
            if (cfg_fanout[l][c] == '0) sums.fanout_zero = 1'b1;
          end else begin
            sums.commit_cells = sums.commit_cells + LINK_SUM_W'(promise_cells[k]);
            sums.commit_desc  = sums.commit_desc + promise_d;
          end
        end
        link_s1[l] <= sums;
      end
    end
  end

  // Over the links
  logic [TOTAL_SUM_W-1:0] commit_cells_s2;
  logic [TOTAL_SUM_W-1:0] commit_desc_s2;
  logic                   fanout_zero_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_total_s2      <= '0;
      desc_total_s2       <= '0;
      unused_total_s2     <= '0;
      floor_desc_total_s2 <= '0;
      commit_cells_s2     <= '0;
      commit_desc_s2      <= '0;
      fanout_zero_s2      <= 1'b0;
    end else begin
      logic [TOTAL_SUM_W-1:0] cells;
      logic [TOTAL_SUM_W-1:0] desc;
      logic [TOTAL_SUM_W-1:0] unused;
      logic [TOTAL_SUM_W-1:0] floor_d;
      logic [TOTAL_SUM_W-1:0] commit_c;
      logic [TOTAL_SUM_W-1:0] commit_d;
      logic                   zero;
      cells    = '0;
      desc     = '0;
      unused   = '0;
      floor_d  = '0;
      commit_c = '0;
      commit_d = '0;
      zero     = 1'b0;
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        cells    = cells + TOTAL_SUM_W'(link_s1[l].cells);
        desc     = desc + TOTAL_SUM_W'(link_s1[l].desc);
        unused   = unused + TOTAL_SUM_W'(link_s1[l].unused);
        floor_d  = floor_d + TOTAL_SUM_W'(link_s1[l].floor_desc);
        commit_c = commit_c + TOTAL_SUM_W'(link_s1[l].commit_cells);
        commit_d = commit_d + TOTAL_SUM_W'(link_s1[l].commit_desc);
        zero     = zero || link_s1[l].fanout_zero;
      end
      cells_total_s2      <= cells;
      desc_total_s2       <= desc;
      unused_total_s2     <= unused;
      floor_desc_total_s2 <= floor_d;
      commit_cells_s2     <= commit_c;
      commit_desc_s2      <= commit_d;
      fanout_zero_s2      <= zero;
    end
  end

  // Limits, compared a stage later to keep the adder trees apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_flags_s3 <= '0;
    end else begin
      config_flags_s3 <= '{
          fanout_zero: fanout_zero_s2,
          desc_over: commit_desc_s2 > TOTAL_SUM_W'(DESC_COMMIT_LIMIT),
          cells_over: commit_cells_s2 > TOTAL_SUM_W'(CELL_COMMIT_LIMIT)
      };
    end
  end

endmodule
