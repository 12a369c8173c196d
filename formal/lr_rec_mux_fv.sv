// Formal harness of the record merge: whole records, every beat once and in order, fair turns.
module lr_rec_mux_fv
  import lr_pkg::*;
#(
    parameter int unsigned INPUTS = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic [INPUTS-1:0]                 in_valid,
    input logic [INPUTS-1:0]                 in_last,
    input logic [INPUTS-1:0][AXI_DATA_W-1:0] in_word,
    input logic                              out_ready
);

  localparam int unsigned SRC_W = 2;  // source number in the top data bits
  localparam int unsigned SEQ_W = 4;  // beat number in the low data bits
  localparam int unsigned SRC_LSB = AXI_DATA_W - SRC_W;

  // RESET SEQUENCE
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // UNIT
  logic      [INPUTS-1:0] in_ready;
  rec_beat_t              in_data  [INPUTS];

  lr_stream_if #(.T(rec_beat_t)) out ();

  always_comb begin
    for (int index = 0; index < INPUTS; index++) begin
      in_data[index].data = in_word[index];
      in_data[index].last = in_last[index];
    end
  end

  assign out.ready = out_ready;

  lr_rec_mux #(
      .INPUTS(INPUTS)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data (in_data),
      .out     (out)
  );

  logic [INPUTS-1:0] in_fire;
  logic              out_fire;
  logic [ SRC_W-1:0] out_source;
  logic [ SEQ_W-1:0] out_seq;

  assign in_fire    = in_valid & in_ready;
  assign out_fire   = out.valid && out.ready;
  assign out_source = out.data.data[SRC_LSB+:SRC_W];
  assign out_seq    = out.data.data[SEQ_W-1:0];

  // BEAT COUNTS
  logic [INPUTS-1:0][SEQ_W-1:0] in_count;
  logic [INPUTS-1:0][SEQ_W-1:0] out_count;
  logic [INPUTS-1:0][SEQ_W-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_count  <= '0;
      out_count <= '0;
    end else begin
      for (int index = 0; index < INPUTS; index++) begin
        in_count[index] <= in_count[index] + SEQ_W'(in_fire[index]);
        if (out_fire && out_source == SRC_W'(index)) begin
          out_count[index] <= out_count[index] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < INPUTS; index++) begin
      pending[index] = in_count[index] - out_count[index];
    end
  end

  // SOURCE RULES
  // Each source holds valid and its beat until taken, and numbers its beats
  // in the low bits and names itself in the top bits. The merge routes data
  // without looking at it, so tagging the data loses no behaviour.
  logic [INPUTS-1:0]                 waiting;
  logic [INPUTS-1:0]                 last_past;
  logic [INPUTS-1:0][AXI_DATA_W-1:0] word_past;

  always_ff @(posedge clk) begin
    waiting   <= (rst_n && !flush) ? (in_valid & ~in_ready) : '0;
    last_past <= in_last;
    word_past <= in_word;
  end

  always_comb begin
    for (int index = 0; index < INPUTS; index++) begin
      assume (in_word[index][SRC_LSB+:SRC_W] == SRC_W'(index));
      assume (in_word[index][SEQ_W-1:0] == in_count[index]);
      if (!first_cycle && rst_n && !flush && waiting[index]) begin
        assume (in_valid[index]);
        assume (in_last[index] == last_past[index]);
        assume (in_word[index] == word_past[index]);
      end
    end
  end

  // RECORD STATE ON BOTH SIDES
  logic             in_open;  // a record is part way through the merge input
  logic [SRC_W-1:0] in_owner;
  logic             out_open;  // a record is part way out of the merge
  logic [SRC_W-1:0] out_owner;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_open   <= 1'b0;
      in_owner  <= '0;
      out_open  <= 1'b0;
      out_owner <= '0;
    end else begin
      for (int index = 0; index < INPUTS; index++) begin
        if (in_fire[index]) begin
          in_open  <= !in_last[index];
          in_owner <= SRC_W'(index);
        end
      end
      if (out_fire) begin
        out_open  <= !out.data.last;
        out_owner <= out_source;
      end
    end
  end

  // TURNS
  // Record starts of other inputs while an input waits to start its own.
  logic [INPUTS-1:0][1:0] passed_over;
  logic [INPUTS-1:0]      start_fire;

  always_comb begin
    for (int index = 0; index < INPUTS; index++) begin
      start_fire[index] = in_fire[index] && !in_open;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      passed_over <= '0;
    end else begin
      for (int index = 0; index < INPUTS; index++) begin
        if (!in_valid[index] || in_fire[index] || (in_open && in_owner == SRC_W'(index))) begin
          passed_over[index] <= '0;
        end else if (|start_fire && passed_over[index] != 2'd3) begin
          passed_over[index] <= passed_over[index] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  logic [SEQ_W-1:0] held;

  always_comb begin
    held = '0;
    for (int index = 0; index < INPUTS; index++) begin
      held = held + pending[index];
    end
  end

  always_comb begin
    if (!first_cycle && rst_n && !flush) begin
      // one input at a time, and only the open record's input while one is open
      assert ($countones(in_ready) <= 1);
      assert (!in_open || (in_ready & ~(INPUTS'(1) << in_owner)) == '0);
      // beats leave once each, in their input's order, from a real input
      assert (!out.valid || out_source < SRC_W'(INPUTS));
      assert (!out.valid || out_seq == out_count[out_source]);
      // no more beats inside than the output buffer holds, and none hidden
      assert (held <= SEQ_W'(2));
      assert ((held == '0) || out.valid);
      // a record leaves whole, with no beat of another input inside it
      assert (!(out.valid && out_open) || out_source == out_owner);
      // an input that waits sees at most one record start of every other input
      for (int index = 0; index < INPUTS; index++) begin
        assert (passed_over[index] <= 2'(INPUTS - 1));
      end
      // the merge takes a beat when it has room
      assert (!(held < SEQ_W'(2) && !in_open && |in_valid) || |in_fire);
      assert (!(held < SEQ_W'(2) && in_open && in_valid[in_owner]) || in_fire[in_owner]);
    end
  end

endmodule
