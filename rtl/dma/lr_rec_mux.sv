// Round-robin merge of record streams that never splits a record.
module lr_rec_mux
  import lr_pkg::*;
#(
    parameter int unsigned INPUTS = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic               [INPUTS-1:0] in_valid,
    output logic               [INPUTS-1:0] in_ready,
    input  rec_beat_t                       in_data [INPUTS],
           lr_stream_if.source              out
);

  localparam int unsigned SEL_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;

  logic [SEL_W-1:0] owner;  // input holding the output mid-record
  logic             locked;
  logic [SEL_W-1:0] last_served;
  logic [SEL_W-1:0] pick;
  logic             pick_valid;
  logic             out_ready;
  logic             push;

  // PADDED INPUTS
  // Inputs are copied into power-of-two arrays so that every index selects a
  // defined entry.
  localparam int unsigned PADDED = 1 << SEL_W;

  logic      [PADDED-1:0] valid_of;
  rec_beat_t              data_of  [PADDED];

  always_comb begin
    valid_of = '0;
    for (int index = 0; index < PADDED; index++) begin
      data_of[index] = '0;
    end
    for (int index = 0; index < INPUTS; index++) begin
      valid_of[index] = in_valid[index];
      data_of[index]  = in_data[index];
    end
  end

  // ARBITRATION
  always_comb begin
    int unsigned candidate;
    candidate  = 0;
    pick       = owner;
    pick_valid = locked && valid_of[owner];
    if (!locked) begin
      for (int step = INPUTS; step >= 1; step--) begin
        candidate = int'(last_served) + step;
        if (candidate >= INPUTS) begin
          candidate -= INPUTS;
        end
        if (valid_of[SEL_W'(candidate)]) begin
          pick       = SEL_W'(candidate);
          pick_valid = 1'b1;
        end
      end
    end
  end

  assign push = pick_valid && out_ready;

  always_comb begin
    in_ready = '0;
    in_ready[pick] = pick_valid && out_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owner       <= '0;
      locked      <= 1'b0;
      last_served <= SEL_W'(INPUTS - 1);
    end else if (push) begin
      owner       <= pick;
      locked      <= !data_of[pick].last;
      last_served <= pick;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  lr_fifo #(
      .WIDTH($bits(rec_beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_ready (out_ready),
      .in_data  (data_of[pick]),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out.data),
      .count    (out_count)
  );

endmodule
