// Drift, retune angle and best reliable candidate of each slot in a track job.
module lr_track_cand
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS),
    localparam int unsigned COUNT_W   = 7
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job constants
    input logic [   FREQ_W-1:0]             step,
    input logic [         23:0]             delay,
    input logic [NUM_SLOTS-1:0][FREQ_W-1:0] ref_freq,
    input logic [NUM_SLOTS-1:0][      15:0] ref_angle,

    // Candidates taken by the record formatter
    input logic                     cand_valid,
    input logic        [FREQ_W-1:0] cand_freq,
    input logic        [FRAC_W-1:0] cand_frac,
    input logic        [ MAG_W-1:0] cand_depth,
    input logic        [SLOT_W-1:0] cand_slot,
    input cand_flags_t              cand_flags,

    // Slots whose best starts again
    input logic [NUM_SLOTS-1:0] clear,

    output logic                                     busy,
    output logic        [NUM_SLOTS-1:0]              best_valid,
    output logic signed [NUM_SLOTS-1:0][ FREQ_W-1:0] best_drift,
    output logic        [NUM_SLOTS-1:0][ FREQ_W-1:0] best_size,   // |drift|
    output cand_flags_t [NUM_SLOTS-1:0]              best_flags,
    output logic        [NUM_SLOTS-1:0][       15:0] best_angle,  // retune angle
    output logic        [NUM_SLOTS-1:0][COUNT_W-1:0] count
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned FRAC_PROD_W = FRAC_W + 1 + FREQ_W;
  localparam int unsigned ANGLE_PROD_W = FREQ_W + 24;

  // Stage k holds a candidate k + 1 cycles after it was taken
  logic        [STAGES-1:0]             valid;
  logic        [STAGES-1:0][SLOT_W-1:0] slot_pipe;
  logic        [       3:0][FREQ_W-1:0] freq_pipe;
  logic        [STAGES-1:0][ MAG_W-1:0] depth_pipe;
  cand_flags_t [STAGES-1:0]             flags_pipe;
  logic        [       9:5][FREQ_W-1:0] drift_pipe;
  logic        [       9:6][FREQ_W-1:0] size_pipe;
  logic        [      15:0]             angle;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], cand_valid};
    end
  end

  always_ff @(posedge clk) begin
    slot_pipe  <= {slot_pipe[STAGES-2:0], cand_slot};
    freq_pipe  <= {freq_pipe[2:0], cand_freq};
    depth_pipe <= {depth_pipe[STAGES-2:0], cand_depth};
    flags_pipe <= {flags_pipe[STAGES-2:0], cand_flags};
  end

  // FRACTION OF A STEP
  // The multipliers' operand registers hold stage 0 of the fraction and
  // stage 5 of the drift.
  logic signed [FRAC_PROD_W-1:0] frac_product;  // stage 2
  logic        [     FREQ_W-1:0] frac_word;  // stage 3
  logic        [     FREQ_W-1:0] dip_freq;  // stage 4

  lr_mul #(
      .A_W     (FRAC_W),
      .B_W     (FREQ_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .P_W     (FRAC_PROD_W)
  ) u_frac_mul (
      .clk (clk),
      .load(1'b1),
      .a   (cand_frac),
      .b   (step),
      .p   (frac_product)
  );

  // Rounded half up to a whole frequency word. The step is signed, so a
  // downward sweep moves the candidate down from its point.
  always_ff @(posedge clk) begin
    frac_word <= frac_product[FRAC_W+:FREQ_W] + FREQ_W'(frac_product[FRAC_W-1]);
    dip_freq  <= freq_pipe[3] + frac_word;
  end

  // DRIFT AND ITS SIZE
  logic [FREQ_W-1:0] drift;

  assign drift = dip_freq - ref_freq[slot_pipe[4][SLOT_BITS-1:0]];

  always_ff @(posedge clk) begin
    drift_pipe[5] <= drift;
    drift_pipe[9:6] <= drift_pipe[8:5];
    size_pipe[6] <= drift_pipe[5][FREQ_W-1] ? -drift_pipe[5] : drift_pipe[5];
    size_pipe[9:7] <= size_pipe[8:6];
  end

  // RETUNE ANGLE
  // Only one turn of the product and its rounding bit are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ANGLE_PROD_W-1:0] angle_product;  // stage 7
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            15:0] correction;  // stage 8

  lr_mul #(
      .A_W     (FREQ_W),
      .B_W     (24),
      .B_SIGNED(1'b0)
  ) u_angle_mul (
      .clk (clk),
      .load(1'b1),
      .a   (drift),
      .b   (delay),
      .p   (angle_product)
  );

  // Rounded half up, modulo one turn
  always_ff @(posedge clk) begin
    correction <= angle_product[39:24] + 16'(angle_product[23]);
    angle      <= ref_angle[slot_pipe[8][SLOT_BITS-1:0]] - correction;
  end

  assign busy = (valid != '0);

  // BEST OF EACH SLOT
  // Read, compare and write back in one cycle, so candidates of one slot in
  // back-to-back cycles need no forwarding.
  logic [SLOT_BITS-1:0] last_slot;
  logic [   FREQ_W-1:0] last_size;
  logic [    MAG_W-1:0] last_depth;
  logic                 better;

  assign last_slot  = slot_pipe[STAGES-1][SLOT_BITS-1:0];
  assign last_size  = size_pipe[9];
  assign last_depth = depth_pipe[STAGES-1];

  logic [NUM_SLOTS-1:0][MAG_W-1:0] best_depth;

  always_comb begin
    better = !flags_pipe[STAGES-1].unreliable && (!best_valid[last_slot] ||
        (last_size < best_size[last_slot]) ||
        ((last_size == best_size[last_slot]) && (last_depth > best_depth[last_slot])));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      best_valid <= '0;
      best_drift <= '0;
      best_size  <= '0;
      best_depth <= '0;
      best_flags <= '0;
      best_angle <= '0;
      count      <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (clear[slot]) begin
          best_valid[slot] <= 1'b0;
          count[slot]      <= '0;
        end
      end
      if (valid[STAGES-1]) begin
        if (count[last_slot] != '1) begin
          count[last_slot] <= count[last_slot] + 1'b1;
        end
        if (better) begin
          best_valid[last_slot] <= 1'b1;
          best_drift[last_slot] <= drift_pipe[9];
          best_size[last_slot]  <= last_size;
          best_depth[last_slot] <= last_depth;
          best_flags[last_slot] <= flags_pipe[STAGES-1];
          best_angle[last_slot] <= angle;
        end
      end
    end
  end

endmodule
