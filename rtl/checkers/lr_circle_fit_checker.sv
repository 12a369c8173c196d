// Bank ownership, result, deadline, idle and pass rules of the circle fit.
module lr_circle_fit_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     active,
    input logic                     halt,
    input logic                     fit_job,
    input logic                     points_take,
    input logic        [STEP_W-1:0] points_step,
    input logic        [SLOT_W-1:0] points_slot,
    input logic                     points_last,
    input logic                     window_valid,
    input logic                     window_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Point values and window fields other than N and the slot are left to the tests
    input fit_window_t              window_data,
    input logic                     pass_start,
    input logic                     pass_ends,
    input logic                     pass_valid,
    input fit_point_t               pass_point,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     window_done,
    input logic                     result_valid,
    input logic        [SLOT_W-1:0] result_slot,
    input logic                     idle,
    input logic        [       1:0] bank_write,
    input logic        [       1:0] bank_read
);

  localparam int unsigned PASS_LATENCY = 4;  // pass_start to the first pass point
  localparam int unsigned AGE_W = 16;
  localparam int unsigned BANKS = 2;

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_OPEN,    // window being written
    OWN_STORED,  // waiting for the datapath
    OWN_FITTING
  } own_e;

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;
  logic checking;
  logic flush;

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
  assign flush    = halt || start || !active;

  // WINDOW MODEL
  // Built from the point stream and the bank enables alone, so that it does
  // not repeat the store's own state.
  own_e [   BANKS-1:0]               own;
  logic [   BANKS-1:0][POINTS_W-1:0] bank_points;
  logic [   BANKS-1:0][  SLOT_W-1:0] bank_slot;
  logic [   BANKS-1:0][   AGE_W-1:0] bank_age;
  logic [   BANKS-1:0]               final_pending;  // last point taken, not yet written
  logic [   BANKS-1:0]               result_pending;
  logic                              older;  // of two stored windows, the first stored

  logic                              take;
  logic                              take_first;
  logic                              take_later;
  logic                              open;
  logic                              open_banked;
  logic                              open_bank;
  logic [POINTS_W-1:0]               open_points;
  logic [  SLOT_W-1:0]               open_slot;
  logic                              write_due;  // a window point was taken in the last cycle

  logic                              accept;
  logic                              head;
  logic                              stored_any;
  logic                              fitting_any;
  logic                              fitting_bank;
  logic                              write_any;
  logic                              write_bank;
  logic [   BANKS-1:0]               freed;
  logic                              take_last_of_open;
  logic                              stored_bank;

  assign take = points_take && fit_job && !flush;
  assign take_first = take && (points_step == '0);
  assign take_later = take && !take_first && open;
  assign accept = window_valid && window_ready;
  assign stored_any = (own[0] == OWN_STORED) || (own[1] == OWN_STORED);
  assign fitting_any = (own[0] == OWN_FITTING) || (own[1] == OWN_FITTING);
  assign fitting_bank = own[1] == OWN_FITTING;
  assign head = ((own[0] == OWN_STORED) && (own[1] == OWN_STORED)) ? older : (own[1] == OWN_STORED);
  assign write_any = bank_write != '0;
  assign write_bank = bank_write[1];

  // The bank of a window whose last point comes before its first write is
  // the one being written in that cycle.
  assign take_last_of_open = (take_first || take_later) && points_last && (open_banked || write_any);
  assign stored_bank = open_banked ? open_bank : write_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_freed
    assign freed[b] = (own[b] == OWN_FREE) || ((own[b] == OWN_FITTING) && window_done);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      own            <= {BANKS{OWN_FREE}};
      final_pending  <= '0;
      result_pending <= '0;
      older          <= 1'b0;
      open           <= 1'b0;
      open_banked    <= 1'b0;
      open_bank      <= 1'b0;
      write_due      <= 1'b0;
    end else begin
      write_due <= take_first || take_later;

      for (int b = 0; b < BANKS; b++) begin
        if ((own[b] == OWN_FITTING) && window_done) begin
          own[b] <= OWN_FREE;
        end
        if (bank_age[b] != '1) begin
          bank_age[b] <= bank_age[b] + 1'b1;
        end
        if (bank_write[b]) begin
          final_pending[b] <= 1'b0;
        end
      end

      if (accept) begin
        own[head] <= OWN_FITTING;
      end

      if (result_valid && fitting_any) begin
        result_pending[fitting_bank] <= 1'b0;
      end

      // A new window's first write claims its bank
      if (open && !open_banked && write_any) begin
        open_banked <= 1'b1;
        open_bank <= write_bank;
        own[write_bank] <= OWN_OPEN;
      end

      if (take_first) begin
        open        <= 1'b1;
        open_banked <= 1'b0;
        open_points <= POINTS_W'(1);
        open_slot   <= points_slot;
        if (open && open_banked) begin
          own[open_bank] <= OWN_FREE;
        end
      end else if (take_later) begin
        open_points <= open_points + 1'b1;
      end

      // The window is stored once its last point is taken. The write of that
      // point follows in the next cycle.
      if (take_last_of_open) begin
        open <= 1'b0;
        own[stored_bank] <= OWN_STORED;
        final_pending[stored_bank] <= 1'b1;
        result_pending[stored_bank] <= 1'b1;
        bank_points[stored_bank] <= take_first ? POINTS_W'(1) : open_points + 1'b1;
        bank_slot[stored_bank] <= take_first ? points_slot : open_slot;
        bank_age[stored_bank] <= AGE_W'(1);
        older <= (own[!stored_bank] == OWN_STORED) ? !stored_bank : stored_bank;
      end
    end
  end

  // BANK OWNERSHIP
  // These are single expressions over the model, for a later proof.
  logic write_claims_free;
  logic write_owned;
  logic read_owned;
  logic start_has_room;

  assign write_claims_free = open && !open_banked && write_any && (bank_write != 2'b11) &&
      (own[write_bank] == OWN_FREE);
  assign write_owned = (bank_write[0] && (own[0] == OWN_OPEN || final_pending[0])) ||
      (bank_write[1] && (own[1] == OWN_OPEN || final_pending[1]));
  assign read_owned = ((bank_read[0] && (own[0] == OWN_FITTING) && !final_pending[0]) ||
                       !bank_read[0]) &&
      ((bank_read[1] && (own[1] == OWN_FITTING) && !final_pending[1]) || !bank_read[1]);
  assign start_has_room = open || (freed != '0);

  bank_write_owned :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !write_any || write_claims_free || write_owned)
  else $error("bank written while it holds a waiting or fitted window, or outside a window");

  write_per_point :
  assert property (@(posedge clk) disable iff (!checking || halt)
      (write_due == write_any) && (bank_write != 2'b11))
  else $error("window point not written exactly once in the cycle after it was taken");

  bank_read_owned :
  assert property (@(posedge clk) disable iff (!checking || halt) read_owned)
  else $error("bank read outside the window being fitted");

  window_start_room :
  assert property (@(posedge clk) disable iff (!checking || halt) !take_first || start_has_room)
  else $error("window begins while both banks hold windows");

  window_in_order :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !take || take_first || !open || (points_step == STEP_W'(open_points)))
  else $error("window point out of step order");

  // WINDOW HAND-OFF
  window_only_when_stored :
  assert property (@(posedge clk) disable iff (!checking || halt) !window_valid || stored_any)
  else $error("window presented that is not stored");

  window_one_at_a_time :
  assert property (@(posedge clk) disable iff (!checking || halt) !accept || !fitting_any)
  else $error("window accepted while another is being fitted");

  window_matches :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !window_valid || !stored_any ||
      ((window_data.points == bank_points[head]) && (window_data.slot == bank_slot[head])))
  else $error("presented window differs from the stored one");

  window_held :
  assert property (@(posedge clk) disable iff (!checking || halt)
      rst_n && window_valid && !window_ready |=> window_valid)
  else $error("window withdrawn before it was accepted");

  // RESULTS
  result_for_fitted_window :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !result_valid || (fitting_any && result_pending[fitting_bank] &&
                        (result_slot == bank_slot[fitting_bank])))
  else $error("result without a window being fitted, a second one, or for another slot");

  result_slot_in_range :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !result_valid || (32'(result_slot) < NUM_SLOTS))
  else $error("result for a slot the build does not have");

  done_after_result :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !window_done || (fitting_any && (!result_pending[fitting_bank] || result_valid)))
  else $error("window done before its result");

  for (genvar b = 0; b < BANKS; b++) begin : g_deadline
    result_in_time :
    assert property (@(posedge clk) disable iff (!checking || halt)
        !result_pending[b] || (32'(bank_age[b]) <= 4 * 32'(bank_points[b]) + FIT_SLACK))
    else $error("fit of bank %0d not done within 4 N + %0d cycles of its last point", b, FIT_SLACK);
  end

  idle_until_result :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !idle || (!open && (result_pending == '0)))
  else $error("idle while a window is stored or fitted without its result in the table");

  // PASSES
  logic [          POINTS_W-1:0] pass_left;
  logic [            STEP_W-1:0] pass_index;
  logic [            STEP_W-1:0] pass_final;
  logic                          pass_two;
  logic [$clog2(PASS_LATENCY):0] pass_wait;
  logic                          pass_due;
  logic                          pass_bank;

  assign pass_due  = (pass_left != '0) && (pass_wait == '0);
  assign pass_bank = accept ? head : fitting_bank;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pass_left <= '0;
      pass_wait <= '0;
    end else if (pass_start) begin
      pass_two   <= pass_ends;
      pass_final <= STEP_W'(bank_points[pass_bank] - 1'b1);
      pass_left  <= pass_ends ? POINTS_W'(2) : bank_points[pass_bank];
      pass_index <= '0;
      pass_wait  <= ($clog2(PASS_LATENCY) + 1)'(PASS_LATENCY - 1);
    end else begin
      if (pass_wait != '0) begin
        pass_wait <= pass_wait - 1'b1;
      end
      if (pass_valid && pass_due) begin
        pass_left  <= pass_left - 1'b1;
        pass_index <= pass_two ? pass_final : pass_index + 1'b1;
      end
    end
  end

  pass_requested_on_window :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !pass_start || ((fitting_any || accept) &&
                      ((pass_left == '0) || (pass_valid && pass_point.last))))
  else $error("pass requested without an accepted window or while one streams");

  pass_point_requested :
  assert property (@(posedge clk) disable iff (!checking || halt) !pass_valid || pass_due)
  else $error("pass point outside a requested pass");

  pass_without_gaps :
  assert property (@(posedge clk) disable iff (!checking || halt) !pass_due || pass_valid)
  else $error("pass late or with a gap");

  pass_order :
  assert property (@(posedge clk) disable iff (!checking || halt)
      !pass_valid || !pass_due ||
      ((pass_point.index == pass_index) && (pass_point.last == (pass_left == POINTS_W'(1)))))
  else $error("pass point out of RF order or last misplaced");

  pass_latency :
  assert property (@(posedge clk) disable iff (!checking || halt)
      rst_n && pass_start |-> ##PASS_LATENCY pass_valid)
  else $error("first pass point not %0d cycles after the request", PASS_LATENCY);

endmodule

bind lr_circle_fit lr_circle_fit_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lr_circle_fit_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (job.start),
    .active      (job.active),
    .halt        (job.halt),
    .fit_job     ((job.desc.kind == lr_pkg::JOB_TRACK) && job.desc.fit),
    .points_take (points.valid && points.ready),
    .points_step (points.data.step),
    .points_slot (points.data.slot),
    .points_last (points.data.last),
    .window_valid(window_valid),
    .window_ready(window_ready),
    .window_data (window),
    .pass_start  (pass_start),
    .pass_ends   (pass_ends),
    .pass_valid  (pass_valid),
    .pass_point  (pass_point),
    .window_done (window_done),
    .result_valid(result_valid),
    .result_slot (result_slot),
    .idle        (results.idle),
    .bank_write  (u_store.ram_we),
    .bank_read   (u_store.ram_cs & ~u_store.ram_we)
);
