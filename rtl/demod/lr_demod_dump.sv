// Hold registers of one sweep point and their serializer to block floating point, one slot per cycle.
module lr_demod_dump
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                                    capture,
    input logic signed  [NUM_SLOTS-1:0][ACC_W-1:0] acc_i,
    input logic signed  [NUM_SLOTS-1:0][ACC_W-1:0] acc_q,
    input logic         [NUM_SLOTS-1:0]            slots,
    input point_flags_t                            flags,
    input logic signed  [    EXP_W-1:0]            exp_adjust,

    output logic  out_valid,
    output dump_t out_data,
    output logic  busy
);

  localparam int unsigned SHIFT_W = $clog2(ACC_W - MANT_W + 1);
  localparam int unsigned INDEX_W = $clog2(NUM_SLOTS);

  // HOLD REGISTERS
  logic signed  [NUM_SLOTS-1:0][ACC_W-1:0] hold_i;
  logic signed  [NUM_SLOTS-1:0][ACC_W-1:0] hold_q;
  logic         [NUM_SLOTS-1:0]            pending;
  point_flags_t                            held_flags;
  logic signed  [    EXP_W-1:0]            held_exp;

  logic         [  INDEX_W-1:0]            next_slot;

  always_ff @(posedge clk) begin
    if (capture) begin
      hold_i     <= acc_i;
      hold_q     <= acc_q;
      held_flags <= flags;
      held_exp   <= exp_adjust;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= '0;
    end else if (capture) begin
      pending <= slots;
    end else if (pending != '0) begin
      pending[next_slot] <= 1'b0;
    end
  end

  always_comb begin
    next_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (pending[slot]) begin
        next_slot = INDEX_W'(slot);
      end
    end
  end

  // EXPONENT
  logic signed [ACC_W-1:0] pick_i;
  logic signed [ACC_W-1:0] pick_q;
  logic [ACC_W-1:MANT_W] changes;  // bit k differs from bit k-1 in I or Q
  logic [SHIFT_W-1:0] shift_next;

  assign pick_i = hold_i[next_slot];
  assign pick_q = hold_q[next_slot];
  assign changes = (pick_i[ACC_W-1:MANT_W] ^ pick_i[ACC_W-2:MANT_W-1])
                 | (pick_q[ACC_W-1:MANT_W] ^ pick_q[ACC_W-2:MANT_W-1]);

  always_comb begin
    shift_next = '0;
    for (int position = MANT_W; position < ACC_W; position++) begin
      if (changes[position]) begin
        shift_next = SHIFT_W'(position - MANT_W + 1);
      end
    end
  end

  logic                      stage_valid;
  logic        [INDEX_W-1:0] stage_slot;
  logic signed [  ACC_W-1:0] stage_i;
  logic signed [  ACC_W-1:0] stage_q;
  logic        [SHIFT_W-1:0] stage_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= (pending != '0);
    end
  end

  always_ff @(posedge clk) begin
    stage_slot  <= next_slot;
    stage_i     <= pick_i;
    stage_q     <= pick_q;
    stage_shift <= shift_next;
  end

  // MANTISSAS
  logic signed [MANT_W-1:0] mant_i;
  logic signed [MANT_W-1:0] mant_q;

  assign mant_i = MANT_W'(stage_i >>> stage_shift);
  assign mant_q = MANT_W'(stage_q >>> stage_shift);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data.word.mant_i       <= mant_i;
    out_data.word.mant_q       <= mant_q;
    out_data.word.exp          <= held_exp + EXP_W'(stage_shift);
    out_data.word.flags        <= held_flags;
    out_data.slot              <= '0;
    out_data.slot[INDEX_W-1:0] <= stage_slot;
  end

  assign busy = (pending != '0) || stage_valid || out_valid;

endmodule
