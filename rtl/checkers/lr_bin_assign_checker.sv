// Slot ownership, list order and end ordering of the bin assigner.
module lr_bin_assign_checker
  import lr_pkg::*;
  import lr_assign_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned DEPTH = LIST_DEPTH
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic                                  halt,
    input logic          [        NUM_SLOTS-1:0] slot_mask,
    input logic                                  comb,
    input logic          [         POINTS_W-1:0] points,
    input logic          [           GRID_W-1:0] grid_points,
    input logic                                  planner_busy,
    input logic                                  commit,
    input logic          [           SLOT_W-1:0] commit_slot,
    input logic                                  assigning,
    input logic          [           SLOT_W-1:0] assign_slot,
    input logic          [        NUM_SLOTS-1:0] slot_used,
    input logic                                  offered,
    input logic                                  replace,
    input logic          [                  5:0] replaced_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input assign_entry_t                         offer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  list_full,
    input logic          [            DEPTH-1:0] filled,
    input assign_entry_t                         entries      [DEPTH],
    input logic                                  records_valid,
    input logic                                  records_ready,
    input logic          [$bits(rec_beat_t)-1:0] records_data,
    input logic                                  window_valid,
    input logic                                  window_ready,
    input logic          [  $bits(window_t)-1:0] window_data,
    input logic                                  assign_done
);

  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SLOTS COMMITTED IN THIS JOB
  logic [NUM_SLOTS-1:0] committed;
  logic                 done_seen;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      committed <= '0;
      done_seen <= 1'b0;
    end else begin
      if (commit) begin
        committed[commit_slot[SLOT_INDEX_W-1:0]] <= 1'b1;
      end
      if (assign_done) begin
        done_seen <= 1'b1;
      end
    end
  end

  // SLOT OWNERSHIP
  slot_committed_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) commit && !start |->
      !committed[commit_slot[SLOT_INDEX_W-1:0]])
  else $error("tone slot committed twice in one job");

  slot_assigned_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) assigning |->
      {1'b0, assign_slot} < (SLOT_W + 1)'(NUM_SLOTS) && !slot_used[assign_slot[SLOT_INDEX_W-1:0]])
  else $error("tone slot assigned twice in one job");

  slot_in_mask :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) commit |->
      {1'b0, commit_slot} < (SLOT_W + 1)'(NUM_SLOTS) && slot_mask[commit_slot[SLOT_INDEX_W-1:0]])
  else $error("commit to a slot outside the job's mask");

  // LIST
  for (genvar index = 0; index + 1 < DEPTH; index++) begin : g_sorted
    list_sorted :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) filled[index+1] |->
        filled[index] && $signed(
        entries[index].cf
    ) <= $signed(
        entries[index+1].cf
    ))
    else $error("candidate list out of order at entry %0d", index);
  end

  // KEEP RULE
  // The tree's result lags the list by two cycles, so candidates must come
  // at least four cycles apart, as one DIP record each.
  logic [1:0] offer_age;  // cycles since the last offer, up to 3

  always @(posedge clk) begin
    if (!rst_n || start) begin
      offer_age <= 2'd3;
    end else if (offered) begin
      offer_age <= '0;
    end else if (offer_age != 2'd3) begin
      offer_age <= offer_age + 1'b1;
    end
  end

  offers_spaced :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || start) offered |-> offer_age == 2'd3)
  else $error("candidates less than four cycles apart");

  replace_only_full :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) replace |-> list_full)
  else $error("replacement in a list with room");

  logic replaced_weakest;
  logic replace_earned;

  always_comb begin
    replaced_weakest = 1'b1;
    for (int index = 0; index < DEPTH; index++) begin
      if ({entries[index].research, entries[index].prominence} <
          {entries[replaced_index[$clog2(DEPTH)-1:0]].research,
           entries[replaced_index[$clog2(DEPTH)-1:0]].prominence}) begin
        replaced_weakest = 1'b0;
      end
    end
    replace_earned = (offer.research && !entries[replaced_index[$clog2(DEPTH)-1:0]].research) ||
        offer.prominence > entries[replaced_index[$clog2(DEPTH)-1:0]].prominence;
  end

  replaces_least_prominent :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) offered && list_full |->
      replaced_weakest && replace == replace_earned)
  else $error("keep rule did not take the least prominent entry");

  // GRID SIZE
  // G = K P from the descriptor at the start. The planner must find it
  // ready in every busy cycle, the first of which can be the fourth after
  // the start.
  logic [GRID_W-1:0] grid_expected;

  always @(posedge clk) begin
    if (start) begin
      grid_expected <= GRID_W'(comb ? $countones(slot_mask) : 1) * GRID_W'(points);
    end
  end

  grid_ready_for_planner :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || start) planner_busy |->
      grid_points == grid_expected)
  else $error("grid size not ready while the window planner runs");

  // END ORDER
  commits_after_records :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) commit |-> !records_valid)
  else $error("commit while an ASSIGN record is pending");

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) assign_done |=> !assign_done)
  else $error("assign_done held for more than one cycle");

  nothing_after_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || start) done_seen |->
      !commit && !records_valid && !window_valid)
  else $error("activity after assign_done");

  // HANDSHAKES
  lr_stream_checker #(
      .WIDTH($bits(rec_beat_t))
  ) u_records (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(halt || start),
      .valid(records_valid),
      .ready(records_ready),
      .data (records_data)
  );

  lr_stream_checker #(
      .WIDTH($bits(window_t))
  ) u_windows (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(halt || start),
      .valid(window_valid),
      .ready(window_ready),
      .data (window_data)
  );

endmodule

bind lr_bin_assign lr_bin_assign_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .DEPTH    (DEPTH)
) u_lr_bin_assign_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (job.start),
    .halt         (job.halt),
    .slot_mask    (slot_mask),
    .comb         (job.desc.comb),
    .points       (job.desc.points),
    .grid_points  (grid_points),
    .planner_busy (planner_busy),
    .commit       (tone_table.commit),
    .commit_slot  (tone_table.commit_slot),
    .assigning    (walking && item_assigns),
    .assign_slot  (slot_next),
    .slot_used    (slot_used),
    .offered       (offered),
    .replace       (replace),
    .replaced_index(6'(weakest_index)),
    .offer         (entry_insert),
    .list_full    (list_full),
    .filled       (filled),
    .entries      (entries),
    .records_valid(records.valid),
    .records_ready(records.ready),
    .records_data (records.data),
    .window_valid (windows.valid),
    .window_ready (windows.ready),
    .window_data  (windows.data),
    .assign_done  (assign_done)
);
