// Buffer manager checker: cell conservation, reference counts and handshakes

`define CHK_FAIL(text) begin failures++; $error text; end

module ptl_bufmgr_chk
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;
#(
    parameter int unsigned NUM_CELLS = ptl_pkg::NUM_CELLS,
    parameter int unsigned NUM_DESC  = ptl_pkg::NUM_DESC
) (
    input logic clk,
    input logic rst_n,

    input logic     bufmgr_ingress_cell_valid,
    input cell_t    bufmgr_ingress_cell,
    input logic     ingress_bufmgr_cell_pop,
    input logic     ingress_bufmgr_spare_valid,
    input cell_t    ingress_bufmgr_spare,
    input logic     bufmgr_ingress_spare_ready,
    input logic     ingress_bufmgr_cellwr_valid,
    input cell_wr_t ingress_bufmgr_cellwr,
    input logic     bufmgr_ingress_cellwr_ready,
    input logic     bufmgr_ingress_init_done,

    input logic                 bufmgr_admit_desc_valid,
    input desc_idx_t            bufmgr_admit_desc,
    input logic                 admit_bufmgr_desc_pop,
    input logic                 admit_bufmgr_descwr_valid,
    input desc_idx_t            admit_bufmgr_descwr_idx,
    input desc_t                admit_bufmgr_descwr,
    input logic                 bufmgr_admit_descwr_ready,
    input logic                 admit_bufmgr_ref_valid,
    input ref_set_t             admit_bufmgr_ref,
    input logic                 bufmgr_admit_ref_ready,
    input logic      [CELL_W:0] bufmgr_admit_free_cells,
    input logic      [DESC_W:0] bufmgr_admit_free_desc,

    input logic      egress_bufmgr_descrd_valid,
    input desc_idx_t egress_bufmgr_descrd_idx,
    input logic      bufmgr_egress_descrd_ready,
    input logic      bufmgr_egress_desc_valid,
    input logic      egress_bufmgr_cellrd_valid,
    input cell_rd_t  egress_bufmgr_cellrd,
    input logic      bufmgr_egress_cellrd_ready,
    input logic      bufmgr_egress_cellrsp_valid,
    input cell_rsp_t bufmgr_egress_cellrsp,
    input logic      egress_bufmgr_release_valid,
    input release_t  egress_bufmgr_release,
    input logic      bufmgr_egress_release_ready,

    // Internal
    input logic      freelist_push_valid,
    input cell_t     freelist_push_cell,
    input logic      freelist_overflow,
    input logic      list_ecc_fatal,
    input logic      walk_job_valid,
    input walk_job_t walk_job,
    input logic      walk_overflow
);

  typedef enum logic [1:0] {
    CELL_UNKNOWN,
    CELL_FREE,
    CELL_SPARE,
    CELL_FRAME
  } cell_state_e;

  int unsigned failures = 0;
  cell_state_e cell_state      [NUM_CELLS];
  int          pending         [NUM_CELLS];
  logic        ref_seen        [NUM_CELLS];
  logic        desc_out        [ NUM_DESC];
  int unsigned free_count;
  int unsigned spare_count;
  int unsigned frame_count;
  int unsigned lost_count;
  int unsigned desc_free_count;
  logic        desc_synced;
  logic        pop_fire;
  logic        spare_fire;
  logic        write_fire;
  logic        ref_fire;
  logic        release_fire;
  logic        desc_pop_fire;

  assign pop_fire      = ingress_bufmgr_cell_pop && bufmgr_ingress_cell_valid;
  assign spare_fire    = ingress_bufmgr_spare_valid && bufmgr_ingress_spare_ready;
  assign write_fire    = ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready;
  assign ref_fire      = admit_bufmgr_ref_valid && bufmgr_admit_ref_ready;
  assign release_fire  = egress_bufmgr_release_valid && bufmgr_egress_release_ready;
  assign desc_pop_fire = admit_bufmgr_desc_pop && bufmgr_admit_desc_valid;

  // Cell and reference model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < NUM_CELLS; k++) begin
        cell_state[k] = CELL_UNKNOWN;
        pending[k]    = 0;
        ref_seen[k]   = 1'b0;
      end
      for (int unsigned k = 0; k < NUM_DESC; k++) begin
        desc_out[k] = 1'b0;
      end
      free_count      = 0;
      spare_count     = 0;
      frame_count     = 0;
      lost_count      = 0;
      desc_free_count = 0;
      desc_synced     = 1'b0;
    end else begin
      // Conservation: free plus spare plus frame cells equal the total, and
      // the design's free counts match the model before this cycle's events
      if (bufmgr_ingress_init_done) begin
        if (free_count + spare_count + frame_count + lost_count != NUM_CELLS) begin
          `CHK_FAIL(
              ("bufmgr_chk: %0d free + %0d spare + %0d frame + %0d lost cells != %0d",
                 free_count, spare_count, frame_count, lost_count, NUM_CELLS));
        end
        if (int'(bufmgr_admit_free_cells) != int'(free_count)) begin
          `CHK_FAIL(
              ("bufmgr_chk: free cell count %0d, expected %0d", bufmgr_admit_free_cells,
                 free_count));
        end
        if (!desc_synced) begin
          desc_free_count = int'(bufmgr_admit_free_desc);
          desc_synced     = 1'b1;
        end else if (int'(bufmgr_admit_free_desc) != int'(desc_free_count)) begin
          `CHK_FAIL(
              ("bufmgr_chk: free descriptor count %0d, expected %0d", bufmgr_admit_free_desc,
                 desc_free_count));
        end
      end

      // Pushes: init fill, spare return, walk
      if (freelist_push_valid) begin
        if (bufmgr_ingress_init_done) begin
          if (cell_state[freelist_push_cell] == CELL_FREE) begin
            `CHK_FAIL(("bufmgr_chk: cell %0d freed twice", freelist_push_cell));
          end else if (cell_state[freelist_push_cell] == CELL_SPARE) begin
            spare_count--;
          end else if (cell_state[freelist_push_cell] == CELL_FRAME) begin
            frame_count--;
          end
        end
        if (cell_state[freelist_push_cell] != CELL_FREE) begin
          free_count++;
        end
        cell_state[freelist_push_cell] = CELL_FREE;
      end
      if (spare_fire && !(freelist_push_valid && freelist_push_cell == ingress_bufmgr_spare)) begin
        `CHK_FAIL(("bufmgr_chk: spare %0d accepted but not pushed", ingress_bufmgr_spare));
      end

      // A free list entry that fails its check is dropped and counted
      if (list_ecc_fatal) begin
        free_count--;
        lost_count++;
      end

      // Pops to ingress
      if (pop_fire) begin
        if (cell_state[bufmgr_ingress_cell] != CELL_FREE) begin
          `CHK_FAIL(("bufmgr_chk: cell %0d allocated while not free", bufmgr_ingress_cell));
        end else begin
          free_count--;
          spare_count++;
        end
        cell_state[bufmgr_ingress_cell] = CELL_SPARE;
      end

      // A spare joins a frame
      if (write_fire) begin
        if (cell_state[ingress_bufmgr_cellwr.idx] != CELL_SPARE) begin
          `CHK_FAIL(
              ("bufmgr_chk: cell %0d written while not held by ingress",
                 ingress_bufmgr_cellwr.idx));
        end else begin
          spare_count--;
          frame_count++;
        end
        cell_state[ingress_bufmgr_cellwr.idx] = CELL_FRAME;
        if (ingress_bufmgr_cellwr.first) begin
          if (pending[ingress_bufmgr_cellwr.idx] != 0) begin
            `CHK_FAIL(
                ("bufmgr_chk: head %0d reused with %0d copies pending",
                   ingress_bufmgr_cellwr.idx, pending[ingress_bufmgr_cellwr.idx]));
          end
          pending[ingress_bufmgr_cellwr.idx]  = 0;
          ref_seen[ingress_bufmgr_cellwr.idx] = 1'b0;
        end
      end

      // Reference counts follow the copies pending
      if (ref_fire) begin
        pending[admit_bufmgr_ref.head] += int'(admit_bufmgr_ref.count);
        ref_seen[admit_bufmgr_ref.head] = 1'b1;
      end
      if (release_fire) begin
        pending[egress_bufmgr_release.head] -= 1;
        if (desc_out[egress_bufmgr_release.desc] != 1'b1) begin
          `CHK_FAIL(("bufmgr_chk: descriptor %0d released while free", egress_bufmgr_release.desc));
        end
        desc_out[egress_bufmgr_release.desc] = 1'b0;
        desc_free_count++;
      end
      if (walk_job_valid && !walk_job.leak) begin
        if (!ref_seen[walk_job.head] || pending[walk_job.head] != 0) begin
          `CHK_FAIL(
              ("bufmgr_chk: frame %0d freed with %0d copies pending", walk_job.head,
                 pending[walk_job.head]));
        end
        ref_seen[walk_job.head] = 1'b0;
      end

      // Descriptors
      if (desc_pop_fire) begin
        if (desc_out[bufmgr_admit_desc]) begin
          `CHK_FAIL(("bufmgr_chk: descriptor %0d allocated twice", bufmgr_admit_desc));
        end
        desc_out[bufmgr_admit_desc] = 1'b1;
        desc_free_count--;
      end
    end
  end

  // Handshakes and slots
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The free list proof, as checked in every unit test: conservation of the
  // cells, a cell pushed only while not free, handed out only while free,
  // and a frame freed only with no copy pending
  logic [CELL_W+1:0] list_held;

  assign list_held = (CELL_W + 2)'(u_freelist.used) + (CELL_W + 2)'(u_freelist.read_valid_q) +
      (CELL_W + 2)'(u_freelist.data_valid_q) + (CELL_W + 2)'(u_freelist.prefetch_count);

  list_holds_free_count :
  assert property (bufmgr_ingress_init_done |->
                   (CELL_W + 2)'(bufmgr_admit_free_cells) ==
                   list_held + (CELL_W + 2)'(list_ecc_fatal))
  else begin
    failures++;
    $error("bufmgr_chk: free list holds %0d cells, free count %0d", list_held,
           bufmgr_admit_free_cells);
  end

  cells_conserved :
  assert property (bufmgr_ingress_init_done |->
                   free_count + spare_count + frame_count + lost_count == NUM_CELLS)
  else begin
    failures++;
    $error("bufmgr_chk: cells not conserved");
  end

  push_not_free :
  assert property (freelist_push_valid && bufmgr_ingress_init_done |->
                   cell_state[freelist_push_cell] != CELL_FREE)
  else begin
    failures++;
    $error("bufmgr_chk: cell pushed twice on the free list");
  end

  pop_only_free :
  assert property (pop_fire |-> cell_state[bufmgr_ingress_cell] == CELL_FREE)
  else begin
    failures++;
    $error("bufmgr_chk: cell handed out while not free");
  end

  free_only_without_copies :
  assert property (walk_job_valid && !walk_job.leak |-> ref_seen[walk_job.head] &&
                   (pending[walk_job.head] == 0))
  else begin
    failures++;
    $error("bufmgr_chk: frame freed with copies pending");
  end
  a_cellwr_slot :
  assert property (bufmgr_ingress_cellwr_ready |=> !bufmgr_ingress_cellwr_ready)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_cellrd_slot :
  assert property (bufmgr_egress_cellrd_ready |=> !bufmgr_egress_cellrd_ready)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_spare_slot :
  assert property (bufmgr_ingress_spare_ready |=> !bufmgr_ingress_spare_ready)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_rsp_beat1 :
  assert property (bufmgr_egress_cellrsp_valid && !bufmgr_egress_cellrsp.beat
                   |=> bufmgr_egress_cellrsp_valid && bufmgr_egress_cellrsp.beat)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_rsp_beat0 :
  assert property (bufmgr_egress_cellrsp_valid && bufmgr_egress_cellrsp.beat |-> $past(
      bufmgr_egress_cellrsp_valid && !bufmgr_egress_cellrsp.beat
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_cell_prefetch_hold :
  assert property (bufmgr_ingress_cell_valid && !ingress_bufmgr_cell_pop
                   |=> bufmgr_ingress_cell_valid && $stable(
      bufmgr_ingress_cell
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_desc_prefetch_hold :
  assert property (bufmgr_admit_desc_valid && !admit_bufmgr_desc_pop
                   |=> bufmgr_admit_desc_valid && $stable(
      bufmgr_admit_desc
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_init_quiet :
  assert property (!bufmgr_ingress_init_done |-> !bufmgr_ingress_cellwr_ready &&
                   !bufmgr_ingress_spare_ready && !bufmgr_admit_descwr_ready &&
                   !bufmgr_admit_ref_ready && !bufmgr_egress_release_ready &&
                   !bufmgr_egress_descrd_ready && !bufmgr_egress_cellrd_ready &&
                   !bufmgr_ingress_cell_valid && !bufmgr_admit_desc_valid)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_no_walk_overflow :
  assert property (!walk_overflow)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_no_list_overflow :
  assert property (!freelist_overflow)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end

  // Fixed response latencies
  a_cell_latency :
  assert property (egress_bufmgr_cellrd_valid && bufmgr_egress_cellrd_ready
                   |-> ##4 bufmgr_egress_cellrsp_valid && !bufmgr_egress_cellrsp.beat)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_desc_latency :
  assert property (egress_bufmgr_descrd_valid && bufmgr_egress_descrd_ready
                   |-> ##3 bufmgr_egress_desc_valid)
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end

  // Requests hold until taken
  a_cellwr_hold :
  assert property (ingress_bufmgr_cellwr_valid && !bufmgr_ingress_cellwr_ready
                   |=> ingress_bufmgr_cellwr_valid && $stable(
      ingress_bufmgr_cellwr
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_spare_hold :
  assert property (ingress_bufmgr_spare_valid && !bufmgr_ingress_spare_ready
                   |=> ingress_bufmgr_spare_valid && $stable(
      ingress_bufmgr_spare
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_descwr_hold :
  assert property (admit_bufmgr_descwr_valid && !bufmgr_admit_descwr_ready
                   |=> admit_bufmgr_descwr_valid && $stable(
      admit_bufmgr_descwr_idx
  ) && $stable(
      admit_bufmgr_descwr
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_ref_hold :
  assert property (admit_bufmgr_ref_valid && !bufmgr_admit_ref_ready
                   |=> admit_bufmgr_ref_valid && $stable(
      admit_bufmgr_ref
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_descrd_hold :
  assert property (egress_bufmgr_descrd_valid && !bufmgr_egress_descrd_ready
                   |=> egress_bufmgr_descrd_valid && $stable(
      egress_bufmgr_descrd_idx
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_cellrd_hold :
  assert property (egress_bufmgr_cellrd_valid && !bufmgr_egress_cellrd_ready
                   |=> egress_bufmgr_cellrd_valid && $stable(
      egress_bufmgr_cellrd
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end
  a_release_hold :
  assert property (egress_bufmgr_release_valid && !bufmgr_egress_release_ready
                   |=> egress_bufmgr_release_valid && $stable(
      egress_bufmgr_release
  ))
  else begin
    failures++;
    $error("bufmgr_chk: assertion failed");
  end

endmodule
