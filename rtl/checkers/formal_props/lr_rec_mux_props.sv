// Every beat taken by the record merge leaves once and in order, and every input gets its turn.
module lr_rec_mux_props
  import lr_pkg::*;
#(
    parameter int unsigned INPUTS = 3,
    localparam int unsigned SEL_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned OUT_DEPTH = 2  // output buffer of the merge
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic      [INPUTS-1:0] in_valid,
    input logic      [INPUTS-1:0] in_ready,
    input rec_beat_t              in_data  [INPUTS],
    input logic                   out_valid,
    input logic                   out_ready,
    input rec_beat_t              out_data
);

  logic [INPUTS-1:0] in_fire;
  logic              out_fire;

  assign in_fire  = in_valid & in_ready;
  assign out_fire = out_valid && out_ready;

  // RECORD STATE AT THE INPUTS
  logic                  in_open;
  logic      [SEL_W-1:0] in_owner;
  logic                  any_fire;
  logic      [SEL_W-1:0] fire_index;
  rec_beat_t             fire_beat;

  always_comb begin
    any_fire   = 1'b0;
    fire_index = '0;
    fire_beat  = '0;
    for (int index = 0; index < INPUTS; index++) begin
      if (in_fire[index]) begin
        any_fire   = 1'b1;
        fire_index = SEL_W'(index);
        fire_beat  = in_data[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_open  <= 1'b0;
      in_owner <= '0;
    end else if (any_fire) begin
      in_open  <= !fire_beat.last;
      in_owner <= fire_index;
    end
  end

  // BEAT MODEL
  // Beats taken from the inputs must leave in the order taken.
  rec_beat_t expected      [$];
  rec_beat_t expected_head;
  logic      expected_any;
  logic      has_room;
  logic      within_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      if (out_fire && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (any_fire) begin
        expected.push_back(fire_beat);
      end
    end
  end

  always_comb begin
    expected_any  = (expected.size() != 0);
    expected_head = expected_any ? expected[0] : '0;
    has_room      = (expected.size() < OUT_DEPTH);
    within_buffer = (expected.size() <= OUT_DEPTH);
  end

  // TURNS
  // Record starts of other inputs while an input waits to start its own
  logic [INPUTS-1:0][SEL_W:0] passed_over;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      passed_over <= '0;
    end else begin
      for (int index = 0; index < INPUTS; index++) begin
        if (!in_valid[index] || in_fire[index] || (in_open && in_owner == SEL_W'(index))) begin
          passed_over[index] <= '0;
        end else if (any_fire && !in_open && passed_over[index] != '1) begin
          passed_over[index] <= passed_over[index] + 1'b1;
        end
      end
    end
  end

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // BEATS
  beat_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      out_valid |-> expected_any && (out_data == expected_head))
  else $error("merge output beat is not the oldest beat taken");

  buffer_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) within_buffer)
  else $error("merge holds more beats than its output buffer");

  takes_when_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      has_room && (in_open ? in_valid[in_owner] : |in_valid) |-> any_fire)
  else $error("merge left a beat waiting while its output buffer had room");

  nothing_hidden :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) expected_any |-> out_valid)
  else $error("merge holds a beat but shows none");

  // FAIRNESS
  for (genvar index = 0; index < INPUTS; index++) begin : g_input
    waits_one_round :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
        passed_over[index] <= (SEL_W + 1)'(INPUTS - 1))
    else $error("merge input %0d passed over more than once by another input", index);
  end

endmodule

bind lr_rec_mux lr_rec_mux_props #(
    .INPUTS(INPUTS)
) u_lr_rec_mux_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_data (out.data)
);
