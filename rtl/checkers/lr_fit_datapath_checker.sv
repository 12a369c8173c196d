// Handshake, pass, timing and accumulator rules of the circle fit datapath.
module lr_fit_datapath_checker
  import lr_pkg::*;
  import lr_fit_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              halt,
    input logic                              window_valid,
    input logic                              window_ready,
    input logic        [     POINTS_W-1:0]   window_points,
    input logic                              pass_start,
    input logic                              pass_ends,
    input logic                              pass_valid,
    input logic                              pass_last,
    input logic                              window_done,
    input logic                              result_valid,
    input logic                              busy,
    // accumulators and what they add
    input logic                              moments_clear,
    input logic                              mean_add,
    input logic        [  FIT_COORD_W-1:0]   mean_x,
    input logic        [  FIT_COORD_W-1:0]   mean_y,
    input logic        [   MEAN_ACC_W-1:0]   sum_x,
    input logic        [   MEAN_ACC_W-1:0]   sum_y,
    input logic                              square_add,
    input logic        [     SQUARE_W-1:0]   uu,
    input logic        [     SQUARE_W-1:0]   vv,
    input logic        [     SQUARE_W-1:0]   uv,
    input logic        [ SQUARE_ACC_W-1:0]   suu,
    input logic        [ SQUARE_ACC_W-1:0]   svv,
    input logic        [ SQUARE_ACC_W-1:0]   suv,
    input logic                              cube_add,
    input logic        [       CUBE_W:0]     uw,
    input logic        [       CUBE_W:0]     vw,
    input logic        [   CUBE_ACC_W-1:0]   suw,
    input logic        [   CUBE_ACC_W-1:0]   svw,
    input logic                              angles_clear,
    input logic                              radius_add,
    input logic        [       RADIUS_W:0]   radius,  // signed offset from the first radius
    input logic        [ RADIUS_ACC_W-1:0]   sum_r,
    input logic                              square_radius_add,
    input logic        [ 2*RADIUS_W+1:0]     square_radius,
    input logic        [RADIUS_SQ_ACC_W-1:0] sum_r2,
    // sequencer's decode register
    input logic        [       SEQ_PC_W-1:0] seq_pc,
    input fit_instr_t                        seq_current
);

  // Shadow sums are kept this much wider, so that an overflow of the
  // design's accumulator shows as a difference.
  localparam int unsigned SPARE = 8;
  localparam int unsigned TIME_W = 16;
  // Of the fit's 4 N + FIT_SLACK cycles after the last point, the window
  // store may take this many to present the window.
  localparam int unsigned STORE_SHARE = 8;

  // The checker ignores the simulator's random start state until a reset
  // has been applied. This initial value is for simulation only.
  logic reset_seen;
  logic checking;
  logic drop;
  logic accept;
  logic [POINTS_W-1:0] points;
  logic [POINTS_W-1:0] remaining;
  logic live;  // an accepted window that was not dropped
  logic result_given;
  logic [TIME_W-1:0] elapsed;
  logic busy_before;  // busy in the previous cycle, low after reset
  logic ended_before;  // window_done or a drop in the previous cycle

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Properties that compare two cycles also sample rst_n, so that no attempt
  // compares a cycle before a reset with one after it. The disable covers only
  // the cycles with rst_n low, and a reset may be a single cycle.

  assign checking = rst_n && reset_seen;
  assign drop     = start || halt;
  assign accept   = window_valid && window_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_before  <= 1'b0;
      ended_before <= 1'b0;
    end else begin
      busy_before  <= busy;
      ended_before <= window_done || drop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      remaining    <= '0;
      live         <= 1'b0;
      result_given <= 1'b0;
      elapsed      <= '0;
    end else begin
      if (accept) begin
        points       <= window_points;
        live         <= 1'b1;
        result_given <= 1'b0;
        elapsed      <= '0;
      end else if (live && elapsed != '1) begin
        elapsed <= elapsed + TIME_W'(1);
      end
      if (window_done) begin
        live <= 1'b0;
      end
      if (result_valid) begin
        result_given <= 1'b1;
      end
      if (pass_start) begin
        remaining <= pass_ends ? POINTS_W'(2) : points;
      end else if (pass_valid && remaining != '0) begin
        remaining <= remaining - POINTS_W'(1);
      end
    end
  end

  // WINDOW HANDSHAKE
  accept_when_idle :
  assert property (@(posedge clk) disable iff (!checking) accept |-> !busy && !live)
  else $error("window accepted while another one is fitted");

  busy_after_accept :
  assert property (@(posedge clk) disable iff (!checking) rst_n && accept && !drop |=> busy)
  else $error("busy low after a window was accepted");

  busy_until_done :
  assert property (@(posedge clk) disable iff (!checking) busy_before && !busy |-> ended_before)
  else $error("busy fell without window_done");

  done_while_live :
  assert property (@(posedge clk) disable iff (!checking) window_done |-> live && busy)
  else $error("window_done without an accepted window");

  done_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) window_done |=> !window_done)
  else $error("window_done held for more than one cycle");

  // RESULT
  result_once :
  assert property (@(posedge clk) disable iff (!checking) result_valid |-> live && !result_given)
  else $error("result without a live window, or a second result for one window");

  result_by_done :
  assert property (@(posedge clk) disable iff (!checking) window_done |-> result_valid || result_given)
  else $error("window_done before its result");

  no_result_after_drop :
  assert property (@(posedge clk) disable iff (!checking) drop |=> !result_valid)
  else $error("result in the cycle after a halt or job start");

  result_in_time :
  assert property (@(posedge clk) disable iff (!checking)
      result_valid |-> elapsed < TIME_W'(4 * points + FIT_SLACK - STORE_SHARE))
  else $error("fit took longer than its share of 4 N + %0d cycles", FIT_SLACK);

  // PASSES
  pass_ends_with_start :
  assert property (@(posedge clk) disable iff (!checking) pass_ends |-> pass_start)
  else $error("pass_ends without pass_start");

  pass_only_when_live :
  assert property (@(posedge clk) disable iff (!checking) pass_start |-> live)
  else $error("pass requested without an accepted window");

  pass_not_while_streaming :
  assert property (@(posedge clk) disable iff (!checking) pass_start |-> remaining == '0 && !pass_valid)
  else $error("pass requested while one is streaming");

  pass_start_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) pass_start |=> !pass_start)
  else $error("pass_start held for more than one cycle");

  entry_expected :
  assert property (@(posedge clk) disable iff (!checking || drop) pass_valid |-> remaining != '0)
  else $error("pass entry beyond the requested pass");

  last_on_final_entry :
  assert property (@(posedge clk) disable iff (!checking || drop)
      pass_valid |-> pass_last == (remaining == POINTS_W'(1)))
  else $error("pass entry last flag does not mark the final entry");

  // ACCUMULATORS
  // Each shadow adds the same terms as the design in a wider sum. Equal
  // sums show that no accumulator overflowed.
  logic signed [MEAN_ACC_W+SPARE-1:0] shadow_x;
  logic signed [MEAN_ACC_W+SPARE-1:0] shadow_y;
  logic signed [SQUARE_ACC_W+SPARE-1:0] shadow_uu;
  logic signed [SQUARE_ACC_W+SPARE-1:0] shadow_vv;
  logic signed [SQUARE_ACC_W+SPARE-1:0] shadow_uv;
  logic signed [CUBE_ACC_W+SPARE-1:0] shadow_uw;
  logic signed [CUBE_ACC_W+SPARE-1:0] shadow_vw;
  logic signed [RADIUS_ACC_W+SPARE-1:0] shadow_r;
  logic [RADIUS_SQ_ACC_W+SPARE-1:0] shadow_r2;

  always_ff @(posedge clk) begin
    if (moments_clear) begin
      shadow_x  <= '0;
      shadow_y  <= '0;
      shadow_uu <= '0;
      shadow_vv <= '0;
      shadow_uv <= '0;
      shadow_uw <= '0;
      shadow_vw <= '0;
    end else begin
      if (mean_add) begin
        shadow_x <= shadow_x + (MEAN_ACC_W + SPARE)'($signed(mean_x));
        shadow_y <= shadow_y + (MEAN_ACC_W + SPARE)'($signed(mean_y));
      end
      if (square_add) begin
        shadow_uu <= shadow_uu + (SQUARE_ACC_W + SPARE)'($signed(uu));
        shadow_vv <= shadow_vv + (SQUARE_ACC_W + SPARE)'($signed(vv));
        shadow_uv <= shadow_uv + (SQUARE_ACC_W + SPARE)'($signed(uv));
      end
      if (cube_add) begin
        shadow_uw <= shadow_uw + (CUBE_ACC_W + SPARE)'($signed(uw));
        shadow_vw <= shadow_vw + (CUBE_ACC_W + SPARE)'($signed(vw));
      end
    end
    if (angles_clear) begin
      shadow_r  <= '0;
      shadow_r2 <= '0;
    end else begin
      if (radius_add) begin
        shadow_r <= shadow_r + (RADIUS_ACC_W + SPARE)'($signed(radius));
      end
      if (square_radius_add) begin
        shadow_r2 <= shadow_r2 + (RADIUS_SQ_ACC_W + SPARE)'(square_radius);
      end
    end
  end

  sums_fit :
  assert property (@(posedge clk) disable iff (!checking || moments_clear)
      shadow_x == (MEAN_ACC_W + SPARE)'($signed(sum_x)) && shadow_y == (MEAN_ACC_W + SPARE)'($signed(sum_y)))
  else $error("coordinate sum overflowed");

  second_moments_fit :
  assert property (@(posedge clk) disable iff (!checking || moments_clear)
      shadow_uu == (SQUARE_ACC_W + SPARE)'($signed(suu)) && shadow_vv == (SQUARE_ACC_W + SPARE)'($signed(svv))
      && shadow_uv == (SQUARE_ACC_W + SPARE)'($signed(suv)))
  else $error("second moment sum overflowed");

  third_moments_fit :
  assert property (@(posedge clk) disable iff (!checking || moments_clear)
      shadow_uw == (CUBE_ACC_W + SPARE)'($signed(suw)) && shadow_vw == (CUBE_ACC_W + SPARE)'($signed(svw)))
  else $error("third moment sum overflowed");

  held_operation :
  assert property (@(posedge clk) disable iff (!checking) seq_current == program_step(seq_pc))
  else $error("the sequencer's held operation is not the one at its pc");

  radius_sums_fit :
  assert property (@(posedge clk) disable iff (!checking || angles_clear)
      shadow_r == (RADIUS_ACC_W + SPARE)'($signed(sum_r)) && shadow_r2 == (RADIUS_SQ_ACC_W + SPARE)'(sum_r2))
  else $error("radius sum overflowed");

endmodule

bind lr_fit_datapath lr_fit_datapath_checker u_lr_fit_datapath_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (job.start),
    .halt             (job.halt),
    .window_valid     (window_valid),
    .window_ready     (window_ready),
    .window_points    (window.points),
    .pass_start       (pass_start),
    .pass_ends        (pass_ends),
    .pass_valid       (pass_valid),
    .pass_last        (pass_point.last),
    .window_done      (window_done),
    .result_valid     (result_valid),
    .busy             (busy),
    .moments_clear    (u_moments.clear),
    .mean_add         (u_moments.mean_valid),
    .mean_x           (u_moments.x),
    .mean_y           (u_moments.y),
    .sum_x            (u_moments.sum_x),
    .sum_y            (u_moments.sum_y),
    .square_add       (u_moments.valid[5]),
    .uu               (u_moments.uu),
    .vv               (u_moments.vv),
    .uv               (u_moments.uv),
    .suu              (u_moments.suu),
    .svv              (u_moments.svv),
    .suv              (u_moments.suv),
    .cube_add         (u_moments.valid[9]),
    .uw               (u_moments.uw),
    .vw               (u_moments.vw),
    .suw              (u_moments.suw),
    .svw              (u_moments.svw),
    .angles_clear     (u_angles.clear),
    .radius_add       (u_angles.valid[u_angles.AT_OFFSET] && u_angles.angle_pass),
    .radius           (u_angles.offset),
    .sum_r            (u_angles.sum_r),
    .square_radius_add(u_angles.valid[u_angles.AT_SQUARE] && u_angles.angle_pass),
    .square_radius    (u_angles.square),
    .sum_r2           (u_angles.sum_r2),
    .seq_pc           (u_seq.pc),
    .seq_current      (u_seq.current)
);
